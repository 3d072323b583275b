// APB accesses held through a reset, and reads with apb_pwdata moving.
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::ApbResult;
using dky::Bench;
using dky::RegInfo;
namespace reg = dky::reg;
namespace review = dky::review;

// The value that the register map gives after the writes of the record. Byte lanes with their
// strobe low keep their value, W1C bits written with 1 clear, and RO and WO registers keep
// theirs. Bits that the hardware sets are not followed, so it serves only where none is set.
uint32_t after_writes(const Bench& bench, uint32_t address) {
  const RegInfo info = dky::reg_info(bench.params, address);
  uint32_t value = info.access == dky::REG_WO ? 0 : info.reset;
  for (const dky::ApbWrite& write : bench.model.writes) {
    if ((write.address & 0xFFFC) != (address & 0xFFFC)) continue;
    const uint32_t lanes = dky::strobe_lanes(write.strobe);
    if (info.access == dky::REG_RW) value = ((value & ~lanes) | (write.data & lanes)) & info.mask;
    if (info.access == dky::REG_W1C) value &= ~(write.data & lanes);
  }
  return value;
}

// STATUS changes with the record, every other register here only by the writes
uint32_t expected_read(const Bench& bench, uint32_t address, uint64_t last) {
  if ((address & 0xFFFC) == reg::STATUS) return bench.model.read_value(address, last);
  return after_writes(bench, address);
}

struct HeldCase {
  std::string name;
  bool write;
  uint32_t address, data, strobe;
};

std::vector<HeldCase> held_cases(const dky::Params& params, int length) {
  const uint32_t plain[] = {reg::SAT_LEVEL, reg::PILEUP, reg::RUN_MODE, reg::CAL, reg::HIT_OPTIONS, reg::TP_THRESHOLD};
  const int channels[] = {0, 5, params.channels - 1, 128, 17, 131};
  const int channel = channels[length - 1];
  const int absent = params.channels < 128 ? params.channels : 132;
  const uint32_t strobe = length % 2 ? 0xF : 0x5;
  const uint32_t global = plain[length - 1];
  const uint32_t pattern = 0x5A5A5A5Au ^ (0x01010101u * uint32_t(length));
  const uint32_t channel_register = length % 2 ? reg::CH_THRESHOLD : reg::CH_COEF_G;
  const std::string index = std::to_string(channel);
  return {
      {"PILEUP read", false, reg::PILEUP, 0, 0},
      {"STATUS read", false, reg::STATUS, 0, 0},
      {"STICKY read", false, reg::STICKY, 0, 0},
      {"STICKY write", true, reg::STICKY, 0xFFFFFFFF, strobe},
      {"RW global write", true, global, global == reg::RUN_MODE ? 1 : pattern, strobe},
      {"BUILD write", true, reg::BUILD, 0xFFFFFFFF, 0xF},
      {"CH_THRESHOLD read of channel " + index, false, reg::channel(channel, reg::CH_THRESHOLD), 0, 0},
      {"channel " + index + " write", true, reg::channel(channel, channel_register), ~pattern, strobe},
      {"read of absent channel " + std::to_string(absent), false, reg::channel(absent, reg::CH_THRESHOLD), 0, 0},
  };
}

struct Reading {
  uint32_t address;
  uint64_t last;
  uint32_t data;
};

}  // namespace

// ACCESS HELD THROUGH RESET
// After lock, with the register away from its reset value and a sticky bit set, the master
// puts out a setup phase and holds the access phase into a reset of 1 to 6 cycles, which starts
// in the first cycle of the access phase, or the second for a channel register. It holds on
// until PREADY, which the first cycle after reset starts as the access's setup phase.
DKY_TEST(apb_held_reset) {
  bench.budget = 100000;
  const dky::Params& params = bench.params;
  int cases = 0, dropped = 0, most_waits[2] = {-1, -1};
  bench.reset();

  for (int length = 1; length <= 6; length++) {
    for (const HeldCase& held : held_cases(params, length)) {
      const std::string what = held.name + " held through a reset of " + std::to_string(length) + " cycles";
      const RegInfo info = dky::reg_info(params, held.address);
      const bool channel = held.address >= reg::CH_BASE;

      // State before the reset
      bench.start_strobes();
      bench.stray_strobes.insert(bench.capture_cycle(bench.captured() + 1) + 4);
      bench.run_crossings(3);
      if (!(review::read(bench, reg::STICKY) & 1)) bench.error(what + ": STICKY[0] not set before the reset");
      if (info.access == dky::REG_RW) {
        const uint32_t away = held.address == reg::RUN_MODE ? dky::MODE_RUN : ~info.reset & info.mask;
        bench.write(held.address, away);
      }

      cases++;
      ApbResult result;
      try {
        result = bench.held_through_reset(held.write, held.address, held.data, held.strobe, channel ? 1 : 0, length);
      } catch (const dky::Failure& failure) {
        if (bench.locked()) throw;

        // The master gives up in a reset, so that the slave sees no access dropped mid-wait
        bench.error(what + ": " + failure.what());
        dropped++;
        bench.reset();
        continue;
      }
      const uint64_t last = bench.cycle - 1;
      most_waits[channel] = std::max(most_waits[channel], result.waits);
      std::printf("%s: %d wait states, data %s%s\n", what.c_str(), result.waits, review::hex(result.data).c_str(),
                  result.error ? " with PSLVERR" : "");
      bench.model.run();

      const bool refused = info.access == dky::REG_NONE || (held.write && info.access == dky::REG_RO);
      if (result.error != refused) bench.error(what + (refused ? ": no PSLVERR" : ": PSLVERR"));
      if (!held.write && !refused) {
        const uint32_t want = expected_read(bench, held.address, last);
        if (result.data != want)
          bench.error(what + ": reads " + review::hex(result.data) + ", expected " + review::hex(want));
      }

      // The bus goes on
      const ApbResult again = bench.read(held.address);
      if (again.error != (info.access == dky::REG_NONE))
        bench.error(what + ": the read that follows " + (again.error ? "raised" : "did not raise") + " PSLVERR");
      if (info.access != dky::REG_NONE) {
        const uint32_t want = expected_read(bench, held.address, bench.cycle - 1);
        if (again.data != want)
          bench.error(what + ": the read that follows gives " + review::hex(again.data) + ", expected " +
                      review::hex(want));
      }
      review::expect_register(bench, reg::ID, 0x444B5A01, what + ": ID afterwards");
    }
  }
  std::printf("held through reset: %d accesses, %d never answered, at most %d wait states global and %d channel\n",
              cases, dropped, most_waits[0], most_waits[1]);
}

// READS WITH PWDATA MOVING
// Every read of the run puts a new word on apb_pwdata in each cycle, with apb_pstrb low: the
// configuration, the commit polls, global reads while running and the readback of every
// channel. The data read are compared with the model.
DKY_TEST(apb_read_pwdata) {
  bench.budget = 200000;
  const dky::Params& params = bench.params;
  dky::RunSetup setup;
  setup.orbit_length = 64;
  setup.latency = 20;

  // Read cycles against the cycle before
  uint64_t read_pairs = 0, moved = 0, strobed = 0;
  bool was_read = false;
  uint32_t previous = 0;
  bench.cycle_hooks.push_back([&](Bench& b) {
    const bool reading = b.top->apb_psel && !b.top->apb_pwrite;
    if (reading && was_read) {
      read_pairs++;
      moved += b.top->apb_pwdata != previous;
    }
    if (reading && b.top->apb_pstrb) strobed++;
    was_read = reading;
    previous = b.top->apb_pwdata;
  });
  bench.read_data_moves = true;
  bench.reset();

  // Thresholds and a mask on a few channels, committed with the configuration
  const std::vector<int> channels = {0, 3, params.channels / 2, params.channels - 1, 128, 131};
  for (int c : channels)
    bench.write(reg::channel(c, reg::CH_THRESHOLD), 0x00480000u | uint32_t(18 + (c % 16)));
  bench.write(reg::channel(3, reg::CH_CTRL), 0x5);
  review::lock(bench, setup);

  // STATUS, BCID, EVENT_COUNT and OUTSTANDING back to back while events are built
  bench.adc.seed_probability = 0.01;
  for (int i = 0; i < 6; i++) review::l1a_at(bench, review::next_crossing(bench) + 4 * i);
  std::vector<Reading> readings;
  const uint32_t globals[] = {reg::STATUS, reg::BCID, reg::EVENT_COUNT, reg::OUTSTANDING};
  const uint64_t end = bench.cycle + 11 * uint64_t(setup.latency + 20);
  for (int i = 0; bench.cycle < end; i++) {
    const uint32_t address = globals[i % 4];
    const ApbResult result = bench.read(address);
    if (result.error) bench.error("read of " + review::hex(address) + " raised PSLVERR");
    readings.push_back({address, bench.cycle - 1, result.data});
  }
  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  int mismatches = 0;
  for (const Reading& reading : readings) {
    const uint32_t want = bench.model.read_value(reading.address, reading.last);
    if (reading.data != want && ++mismatches <= 8)
      bench.error("read of " + review::hex(reading.address) + " ending in cycle " + std::to_string(reading.last) +
                  " gives " + review::hex(reading.data) + ", expected " + review::hex(want));
  }

  // STATUS and CH_PEDESTAL with their wait states, and the per-channel registers
  int status_waits = -1, pedestal_waits = -1;
  const ApbResult status = bench.read(reg::STATUS);
  status_waits = status.waits;
  if (status.error || status.data != bench.model.read_value(reg::STATUS, bench.cycle - 1))
    bench.error("STATUS reads " + review::hex(status.data));
  for (int c : channels) {
    const int slot = params.slot_of_index(c);
    const ApbResult pedestal = bench.read(reg::lane_value(c, reg::CH_PEDESTAL));
    const uint32_t want = uint32_t(bench.model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF;
    pedestal_waits = std::max(pedestal_waits, pedestal.waits);
    if (pedestal.error || pedestal.data != want)
      bench.error("channel " + std::to_string(c) + ": CH_PEDESTAL reads " + review::hex(pedestal.data) +
                  ", expected " + review::hex(want));
    for (uint32_t offset = reg::CH_CTRL; offset <= reg::CH_NEIGHBORS_1; offset += 4) {
      const uint32_t address = reg::channel(c, offset);
      if (dky::reg_info(params, address).access == dky::REG_NONE) continue;
      const ApbResult result = bench.read(address);
      const uint32_t value = after_writes(bench, address);
      if (result.error || result.data != value)
        bench.error("read of " + review::hex(address) + " gives " + review::hex(result.data) +
                    (result.error ? " with PSLVERR" : "") + ", expected " + review::hex(value));
    }
  }

  // Lane-resident values of every channel, status, sticky bits and counters
  dky::check_counters(bench);
  dky::check_readback(bench);
  bench.cycle_hooks.clear();

  if (read_pairs == 0 || moved != read_pairs) bench.error("apb_pwdata held in some read cycle");
  if (strobed) bench.error("apb_pstrb not low in a read");
  std::printf("reads with apb_pwdata moving: %llu read cycles after a read cycle, %llu with new data; "
              "STATUS %d wait states, CH_PEDESTAL up to %d\n",
              (unsigned long long)read_pairs, (unsigned long long)moved, status_waits, pedestal_waits);
}
