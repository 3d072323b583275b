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
    if (info.access == dky::REG_NONE) continue;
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
