// Register reset values and APB access.
#include <cstdio>
#include <vector>

#include "Vdky_top.h"
#include "tests.h"

namespace {

using dky::ApbResult;
using dky::Bench;
using dky::RegInfo;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

// ADDRESS LISTS
std::vector<uint32_t> all_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a < 0x200; a += 4) list.push_back(a);
  for (uint32_t a = 0x400; a < 0x500; a += 4) list.push_back(a);
  for (uint32_t a = 0x1000; a < 0x2080; a += 4) list.push_back(a);
  for (uint32_t a = 0x3000; a < 0x3840; a += 4) list.push_back(a);
  for (uint32_t a : {0x0500u, 0x0FFCu, 0x2080u, 0x2FFCu, 0x3840u, 0x4000u, 0x8000u, 0xFFFCu}) list.push_back(a);
  return list;
}

// The optimal-filter registers have a test of their own, of_regs
bool of_register(const dky::Params& params, uint32_t address) {
  return address == dky::reg::OF_CTRL || dky::reg_info(params, address).direct ||
         (address >= dky::reg::OF_SET && address < dky::reg::OF_SET + 0x20);
}

void expect_read(Bench& bench, uint32_t address, uint32_t value, const char* what) {
  const ApbResult result = bench.read(address);
  if (result.error || result.data != value)
    bench.error(std::string(what) + ": read of " + hex(address) + " gives " + hex(result.data) +
                (result.error ? " with PSLVERR" : "") + ", expected " + hex(value));
}

void expect_write(Bench& bench, uint32_t address, uint32_t data, uint32_t strobe, bool error, const char* what) {
  const ApbResult result = bench.write(address, data, strobe);
  if (result.error != error)
    bench.error(std::string(what) + ": write of " + hex(data) + " to " + hex(address) +
                (error ? " gave no PSLVERR" : " gave PSLVERR"));
}

}  // namespace

// RESET VALUES
DKY_TEST(reset_smoke) {
  bench.budget = 60000;
  bench.reset(6, true);

  // First cycle after reset
  expect_read(bench, dky::reg::ID, 0x444B5A01, "first access after reset");

  for (uint32_t address : all_addresses()) {
    const RegInfo info = dky::reg_info(bench.params, address);
    if (info.access == dky::REG_NONE || of_register(bench.params, address)) continue;
    const uint32_t value = info.access == dky::REG_WO ? 0 : info.reset;
    expect_read(bench, address, value, "reset value");
  }
  const uint32_t build = uint32_t(bench.params.channels) | uint32_t(bench.params.neighbors) << 8 |
                         uint32_t(bench.params.lanes()) << 12 | uint32_t(bench.params.latency_depth) << 16;
  expect_read(bench, dky::reg::BUILD, build, "BUILD against the harness parameters");

  // Idle outputs while unlocked
  for (int i = 0; i < 50; i++) {
    bench.step();
    if (bench.top->link_valid || bench.top->edge_left_out || bench.top->edge_right_out || bench.top->cal_inject ||
        bench.top->alarm)
      bench.error("output active before the first strobe");
  }

  // A second reset from a running state
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(20);
  bench.reset(3, true);
  expect_read(bench, dky::reg::RUN_MODE, 0, "run mode after a second reset");
  expect_read(bench, dky::reg::STATUS, 0, "status after a second reset");
}

// READ AND WRITE ACCESS
DKY_TEST(apb_regs) {
  bench.budget = 600000;
  bench.reset();

  for (uint32_t address : all_addresses()) {
    const RegInfo info = dky::reg_info(bench.params, address);
    if (of_register(bench.params, address)) continue;
    switch (info.access) {
      case dky::REG_NONE:
        if (bench.read(address).error == false) bench.error("read of unmapped " + hex(address) + " gave no PSLVERR");
        expect_write(bench, address, 0xFFFFFFFF, 0xF, true, "unmapped");
        break;

      case dky::REG_RO:
        expect_write(bench, address, ~info.reset, 0xF, true, "read-only");
        expect_read(bench, address, info.reset, "read-only after refused write");
        break;

      case dky::REG_WO:
        expect_write(bench, address, 0xFFFFFFFF, 0xF, false, "write-only");
        expect_read(bench, address, 0, "write-only");
        break;

      case dky::REG_W1C:
        expect_write(bench, address, 0xFFFFFFFF, 0xF, false, "write 1 to clear");
        expect_read(bench, address, 0, "write 1 to clear");
        break;

      case dky::REG_RW:
        if (address == dky::reg::RUN_MODE) {
          expect_write(bench, address, 1, 0xF, false, "run mode");
          expect_read(bench, address, 1, "run mode");
          expect_write(bench, address, 2, 0xF, false, "run mode");
          expect_write(bench, address, 3, 0xF, true, "run mode 3");
          expect_read(bench, address, 2, "run mode after refused 3");
          expect_write(bench, address, 0, 0xF, false, "run mode");
          expect_read(bench, address, 0, "run mode");
        } else if (address == dky::reg::COMMIT) {
          expect_write(bench, address, 1, 0xF, false, "commit while unlocked");
          bench.steps(4);
          expect_read(bench, address, 0, "commit done within 4 cycles while unlocked");
        } else if (!info.staged) {
          expect_write(bench, address, 0xFFFFFFFF, 0xF, false, "hit counter clear");
          expect_read(bench, address, 0, "hit counter after clear");
        } else {
          for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
            expect_write(bench, address, pattern, 0xF, false, "pattern");
            expect_read(bench, address, pattern & info.mask, "pattern");
          }
          expect_write(bench, address, 0, 0xF, false, "byte strobes");
          uint32_t expected = 0;
          for (int b = 0; b < 4; b++) {
            expect_write(bench, address, 0xFFFFFFFF, 1u << b, false, "byte strobes");
            expected |= 0xFFu << (8 * b);
            expect_read(bench, address, expected & info.mask, "byte strobes");
          }
          expect_write(bench, address, info.reset, 0xF, false, "restore");
        }
        break;
    }
  }
}

// OPTIMAL-FILTER REGISTERS
// Reset values, read back and byte strobes of OF_CTRL and the direct registers, the OF_SET
// words that the build does not have, and writes refused while STATUS[9] is 1, unlocked and
// locked. Every direct write's PSLVERR and every read of STATUS and of a direct register is also
// compared with the model over the whole record.
namespace {

struct OfAccess {
  size_t write;  // index into the model's writes, or SIZE_MAX for a read
  uint64_t cycle;
  uint32_t address, data;
  bool error;
};

struct OfRecorder {
  Bench& bench;
  std::vector<OfAccess> accesses;

  bool write(uint32_t address, uint32_t data, uint32_t strobe = 0xF) {
    const ApbResult result = bench.write(address, data, strobe);
    accesses.push_back({bench.model.writes.size() - 1, bench.cycle - 1, address, data, result.error});
    return result.error;
  }
  uint32_t read(uint32_t address) {
    const ApbResult result = bench.read(address);
    accesses.push_back({SIZE_MAX, bench.cycle - 1, address, result.data, result.error});
    if (result.error) bench.error("read of " + hex(address) + " gave PSLVERR");
    return result.data;
  }
  void expect(uint32_t address, uint32_t value, const char* what) {
    const uint32_t seen = read(address);
    if (seen != value) bench.error(std::string(what) + ": " + hex(address) + " reads " + hex(seen) + ", expected " + hex(value));
  }
  void expect_refused(uint32_t address, uint32_t data, uint32_t strobe, bool refused, const char* what) {
    if (write(address, data, strobe) != refused)
      bench.error(std::string(what) + ": write of " + hex(data) + " to " + hex(address) +
                  (refused ? " was not refused" : " was refused"));
  }
};

std::vector<uint32_t> of_addresses() {
  std::vector<uint32_t> list = {dky::reg::OF_CTRL, dky::reg::OF_TIME_MIN};
  for (uint32_t a = dky::reg::OF_COEF; a < dky::reg::OF_SET + 0x20; a += 4) list.push_back(a);
  return list;
}

}  // namespace

DKY_TEST(of_regs) {
  namespace reg = dky::reg;
  bench.budget = 400000;
  bench.reset();
  OfRecorder of{bench, {}};
  const dky::Params& params = bench.params;

  // Reset values, and the absent OF_SET words
  for (uint32_t address : of_addresses()) {
    const RegInfo info = dky::reg_info(params, address);
    if (info.access == dky::REG_NONE) {
      if (!bench.read(address).error) bench.error("read of absent " + hex(address) + " gave no PSLVERR");
      expect_write(bench, address, 0xFFFFFFFF, 0xF, true, "absent OF_SET word");
      continue;
    }
    of.expect(address, info.reset, "reset value");
  }
  of.expect(reg::STATUS, 0, "STATUS after reset");

  // Patterns and byte strobes while the filter is idle
  for (uint32_t address : of_addresses()) {
    const RegInfo info = dky::reg_info(params, address);
    if (info.access == dky::REG_NONE) continue;
    for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
      of.expect_refused(address, pattern, 0xF, false, "pattern");
      of.expect(address, pattern & info.mask, "pattern");
    }
    of.expect_refused(address, 0, 0xF, false, "byte strobes");
    uint32_t expected = 0;
    for (int b = 0; b < 4; b++) {
      of.expect_refused(address, 0xFFFFFFFF, 1u << b, false, "byte strobes");
      expected |= 0xFFu << (8 * b);
      of.expect(address, expected & info.mask, "byte strobes");
    }
    of.expect_refused(address, info.reset, 0xF, false, "restore");
  }

  // Unlocked: ENABLE is active from the edge that ends the COMMIT write
  of.expect_refused(reg::of_coef_a(1, 3), 0x1234, 0xF, false, "coefficient before ENABLE");
  of.write(reg::OF_CTRL, 1);
  of.write(reg::COMMIT, 1);
  of.expect(reg::STATUS, 1u << 9, "STATUS[9] after an unlocked commit of ENABLE");
  of.expect_refused(reg::OF_TIME_MIN, 7, 0xF, true, "OF_TIME_MIN while busy");
  of.expect_refused(reg::of_coef_a(1, 3), 0x4321, 0xF, true, "coefficient while busy");
  of.expect_refused(reg::of_coef_b(3, 7), 0x8000, 0x3, true, "coefficient while busy");
  of.expect_refused(reg::of_set(0), 0xFFFFFFFF, 0x0, true, "OF_SET_0 with no strobe while busy");
  of.expect(reg::OF_TIME_MIN, 400, "OF_TIME_MIN after a refused write");
  of.expect(reg::of_coef_a(1, 3), 0x1234, "coefficient after a refused write");
  of.expect(reg::of_coef_b(3, 7), 0, "coefficient after a refused write");
  of.expect(reg::of_set(0), 0, "OF_SET_0 after a refused write");
  of.expect_refused(reg::OF_CTRL, 3, 0xF, false, "OF_CTRL while busy");

  // RECORDS_ONLY alone has no effect and leaves the filter idle
  of.write(reg::OF_CTRL, 2);
  of.write(reg::COMMIT, 1);
  of.expect(reg::STATUS, 0, "STATUS[9] with RECORDS_ONLY alone");
  of.expect(reg::OF_CTRL, 2, "OF_CTRL staged");
  of.expect_refused(reg::OF_TIME_MIN, 1000, 0xF, false, "OF_TIME_MIN with RECORDS_ONLY alone");

  // Locked: the active value changes at the start of P(B). The writes between the polls may
  // meet B, so only the model judges them.
  bench.orbit_length = 40;
  of.write(reg::ORBIT_LEN, 40);
  of.write(reg::OF_CTRL, 0);
  of.write(reg::COMMIT, 1);
  bench.start_strobes();
  bench.run_crossings(3);
  of.write(reg::OF_CTRL, 1);
  of.write(reg::COMMIT, 1);
  bool seen_busy = false;
  for (int i = 0; i < 200 && !seen_busy; i++) {
    seen_busy = of.read(reg::STATUS) >> 9 & 1;
    if (!seen_busy) of.write(reg::of_set(0), uint32_t(i));
  }
  if (!seen_busy) bench.error("STATUS[9] never rose after a commit of ENABLE");
  of.expect_refused(reg::OF_TIME_MIN, 0x1FFFF, 0xF, true, "OF_TIME_MIN after B");
  of.write(reg::OF_CTRL, 0);
  of.write(reg::COMMIT, 1);
  bool seen_idle = false;
  for (int i = 0; i < 200 && !seen_idle; i++) {
    seen_idle = !(of.read(reg::STATUS) >> 9 & 1);
    if (!seen_idle) of.write(reg::of_coef_b(0, 0), uint32_t(i));
  }
  if (!seen_idle) bench.error("STATUS[9] never fell after a commit of ENABLE = 0");
  of.expect_refused(reg::OF_TIME_MIN, 0x1FFFF, 0xF, false, "OF_TIME_MIN after the filter went idle");
  of.expect(reg::OF_TIME_MIN, 0x1FFFF, "OF_TIME_MIN");

  // Both edges of STATUS[9] at every phase: reads three cycles apart, started at four offsets
  for (int trial = 0; trial < 4; trial++) {
    for (bool enable : {true, false}) {
      of.write(reg::OF_CTRL, uint32_t(enable));
      of.write(reg::COMMIT, 1);
      bench.steps(uint64_t(trial));
      bool reached = false;
      for (int i = 0; i < 400 && !reached; i++) reached = bool(of.read(reg::STATUS) >> 9 & 1) == enable;
      if (!reached) bench.error("STATUS[9] never followed a commit of ENABLE = " + std::to_string(int(enable)));
    }
  }

  // The whole record against the model
  bench.model.crossings.resize(size_t(bench.captured() + 1));
  bench.model.run();
  int differences = 0;
  for (const OfAccess& access : of.accesses) {
    const bool direct = dky::reg_info(params, access.address).direct;
    if (access.write != SIZE_MAX) {
      if (direct && access.error != bench.model.refused(access.write) && ++differences <= 5)
        bench.error("write to " + hex(access.address) + " ending in cycle " + std::to_string(access.cycle) +
                    (access.error ? " refused, the model takes it" : " taken, the model refuses it"));
      continue;
    }
    if (!direct && access.address != reg::STATUS) continue;
    const uint32_t want = bench.model.read_value(access.address, access.cycle);
    if (access.data != want && ++differences <= 5)
      bench.error("read of " + hex(access.address) + " ending in cycle " + std::to_string(access.cycle) + " gives " +
                  hex(access.data) + ", the model " + hex(want));
  }
  if (differences > 5) bench.error(std::to_string(differences) + " accesses differ from the model");
}
