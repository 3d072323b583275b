// Shared steps of the review, fault and target tests.

#include "review_util.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "Vdky_top.h"
#include "verilated.h"
#if VM_VPI
#include "verilated_vpi.h"
#endif

namespace dky {
namespace review {

// FLOW
void start(Bench& bench, const RunSetup& setup, bool to_run) {
  bench.reset();
  lock(bench, setup, to_run);
}

void lock(Bench& bench, const RunSetup& setup, bool to_run) {
  configure(bench, setup);
  bench.start_strobes();
  set_mode(bench, MODE_PEDESTAL);
  bench.run_crossings(setup.pedestal_crossings);
  if (to_run) set_mode(bench, MODE_RUN);
}

void stop_and_check(Bench& bench) {
  set_mode(bench, MODE_OFF);
  bench.run_crossings(12);
  check_against_model(bench);
  check_lane_values(bench);
}

// Until no event is outstanding
void drain(Bench& bench) {
  for (int i = 0; i < 1000; i++) {
    if (read(bench, reg::OUTSTANDING) == 0) return;
    bench.run_crossings(10);
  }
  throw Failure("events still outstanding after 10000 crossings");
}

void finish(Bench& bench, int latency) {
  drain_and_stop(bench, latency);
  check_against_model(bench);
  check_counters(bench);
  check_lane_values(bench);
}

// The crossing after the one whose fast commands are already decided
int64_t next_crossing(Bench& bench) { return bench.captured() + 2; }

void l1a_at(Bench& bench, int64_t crossing) { bench.scripted[crossing].l1a = true; }

uint32_t read(Bench& bench, uint32_t address) {
  const ApbResult result = bench.read(address);
  if (result.error) bench.error("read of " + hex(address) + " raised PSLVERR");
  return result.data;
}

void expect_register(Bench& bench, uint32_t address, uint32_t value, const std::string& what) {
  const uint32_t seen = read(bench, address);
  if (seen != value) bench.error(what + " reads " + hex(seen) + ", expected " + hex(value));
}

void commit_value(Bench& bench, uint32_t address, uint32_t value) {
  bench.write(address, value);
  bench.commit();
}

std::vector<int> lane_slots(const Params& params, int lane) {
  std::vector<int> indices;
  for (int s = 0; s < 11; s++) {
    const int index = params.index_of_slot(s * params.lanes() + lane);
    if (index >= 0) indices.push_back(index);
  }
  return indices;
}

double pedestal_counts(Bench& bench, int channel) {
  return double(read(bench, reg::lane_value(channel, reg::CH_PEDESTAL)) & 0xFFFFFF) / 1024.0;
}

// Adjacent chips' bits of a crossing not yet launched
void set_edges(Bench& bench, int64_t crossing, uint8_t left, uint8_t right) {
  if (crossing <= bench.captured() || crossing >= int64_t(bench.model.crossings.size()))
    throw Failure("edge bits of crossing " + std::to_string(crossing) + " can no longer be set");
  bench.model.crossings[size_t(crossing)].edge_left = left;
  bench.model.crossings[size_t(crossing)].edge_right = right;
}

void run_to(Bench& bench, int64_t crossing) {
  while (bench.captured() < crossing) bench.step();
}

void still_samples(Bench& bench) {
  bench.adc.noise_rms = 0.01;
  bench.adc.drift_amplitude = 0;
  for (int c = 0; c < bench.params.channels; c++) bench.adc.baseline[size_t(c)] = 300 + 5 * c;
}

void raise_samples(Bench& bench, int64_t from, int64_t to) {
  for (int64_t t = from; t <= to; t++)
    for (int c = 0; c < bench.params.channels; c++) bench.adc.forced[{c, t}] = uint16_t(300 + 5 * c + 6);
}

Model model_now(Bench& bench) {
  Model model = bench.model;
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();
  return model;
}

// COMMITS
namespace {
// First crossing captured after the cycle given, the first whose period starts two or more cycles after it
int64_t first_captured_after(const Bench& bench, uint64_t cycle) {
  int64_t first = bench.captured() + 1;
  while (first > 0 && bench.model.crossings[size_t(first - 1)].capture_cycle > cycle) first--;
  return first;
}

int64_t next_orbit_start(int64_t crossing, int orbit) { return (crossing + orbit - 1) / orbit * orbit; }
}  // namespace

int64_t commit_crossing(const Bench& bench, uint64_t written) {
  if (!bench.locked()) throw Failure("a commit written before the first strobe has no crossing B");
  return next_orbit_start(first_captured_after(bench, written), bench.orbit_length);
}

int64_t commit_ahead(Bench& bench, int lead) {
  if (!bench.locked()) throw Failure("a commit written before the first strobe has no crossing B");

  // The write can end after the next capture, so count the lead from the crossing after it
  const int orbit = bench.orbit_length;
  while (next_orbit_start(bench.captured() + 1, orbit) - (bench.captured() + 2) < lead) bench.run_crossings(1);
  bench.write(reg::COMMIT, 1);

  const int64_t first = first_captured_after(bench, bench.commit_cycle);
  const int64_t b = next_orbit_start(first, orbit);
  if (b - first < lead)
    throw Failure("COMMIT ended in cycle " + std::to_string(bench.commit_cycle) + ", so B = " + std::to_string(b) +
                  " is " + std::to_string(b - first) + " crossings after crossing " + std::to_string(first) +
                  ", the first it could take, not " + std::to_string(lead));
  return b;
}

void wait_commit(Bench& bench) {
  const uint64_t longest = 11 * uint64_t(bench.orbit_length + 9) + 8;
  while (read(bench, reg::COMMIT) & 1) {
    const uint64_t sampled = bench.cycle - 2;  // a global read returns the cycle before its last
    if (sampled > bench.commit_cycle + longest)
      throw Failure("commit written in cycle " + std::to_string(bench.commit_cycle) + " still pending in cycle " +
                    std::to_string(sampled));
    bench.run_crossings(1);
  }
}

void expect_undrawn(const Bench& bench, int64_t crossing, const std::string& what) {
  if (crossing < int64_t(bench.model.crossings.size()))
    throw Failure(what + " at crossing " + std::to_string(crossing) + " placed too late, its samples are drawn");
}

ApbResult access_in_cycle(Bench& bench, uint64_t last, uint32_t address, bool write, uint32_t data,
                          uint32_t probe_data, int known_waits) {
  auto access = [&](uint32_t value) { return write ? bench.write(address, value) : bench.read(address); };
  int waits = known_waits;
  const uint64_t ahead = waits < 0 ? PLACE_AHEAD : uint64_t(waits) + 1;
  if (bench.cycle + ahead > last) throw Failure("too late to place the access of " + hex(address));
  if (waits < 0) {
    while (bench.cycle + PLACE_AHEAD < last) bench.step();
    waits = access(probe_data).waits;
    while (bench.cycle + 56 + uint64_t(waits) < last) bench.step();
    waits = access(probe_data).waits;
  }
  while (bench.cycle + 1 + uint64_t(waits) < last) bench.step();
  const ApbResult result = access(data);
  if (bench.cycle - 1 != last)
    bench.error("access of " + hex(address) + " completed in cycle " + std::to_string(bench.cycle - 1) +
                ", not in cycle " + std::to_string(last) + " as placed");
  return result;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

// FRAMES
double seed_probability(const Params& params, double kept) {
  return 1.0 - std::pow(1.0 - kept, 1.0 / (3.0 * (1 + params.neighbors)));
}

double kept_fraction(const Bench& bench, size_t first) {
  double kept = 0, possible = 0;
  for (size_t i = first; i < bench.frames.size(); i++) {
    const Event& seen = bench.frames[i].decoded;
    if (seen.partial || seen.truncated) continue;
    kept += double(seen.shipped.size());
    possible += bench.params.channels;
  }
  return possible > 0 ? kept / possible : 0;
}

int compare_data(Bench& bench, const std::vector<size_t>& skipped) {
  Model& model = bench.model;
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();
  if (bench.frames.size() != model.events.size())
    bench.error(std::to_string(bench.frames.size()) + " frames for " + std::to_string(model.events.size()) +
                " accepted triggers");
  int compared = 0;
  const size_t count = std::min(bench.frames.size(), model.events.size());
  for (size_t i = 0; i < count; i++) {
    if (std::find(skipped.begin(), skipped.end(), i) != skipped.end()) continue;
    const Frame& frame = bench.frames[i];
    const Event& want = model.events[i];
    const std::string name = "frame " + std::to_string(i);
    if (!frame.valid) continue;
    const Event& seen = frame.decoded;
    if (seen.id != want.id || seen.bcid != want.bcid || seen.orbit != want.orbit || seen.window != want.window) {
      bench.error(name + ": header differs from the prediction");
      continue;
    }
    if (seen.partial != want.partial) bench.error(name + ": partial flag differs");
    size_t next = 0;
    for (const ShippedChannel& got : seen.shipped) {
      while (seen.truncated && next < want.shipped.size() && want.shipped[next].channel != got.channel) next++;
      if (next >= want.shipped.size() || want.shipped[next].channel != got.channel ||
          want.shipped[next].samples != got.samples || want.shipped[next].saturated != got.saturated ||
          want.shipped[next].pileup != got.pileup) {
        bench.error(name + ": channel " + std::to_string(got.channel) + " differs from the prediction");
        break;
      }
      next++;
    }
    if (!seen.truncated && seen.shipped.size() != want.shipped.size())
      bench.error(name + ": " + std::to_string(seen.shipped.size()) + " channels shipped, expected " +
                  std::to_string(want.shipped.size()));
    compared++;
  }
  return compared;
}

// PUBLIC SIGNAL ACCESS
#if VM_VPI
namespace {
// Generate blocks are internal scopes, not modules
void walk(vpiHandle scope, std::vector<std::pair<std::string, Instance>>& found) {
  vpiHandle iterator = vpi_iterate(scope ? vpiInternalScope : vpiModule, scope);
  if (!iterator) return;
  while (vpiHandle module = vpi_scan(iterator)) {
    const char* definition = vpi_get(vpiType, module) == vpiModule ? vpi_get_str(vpiDefName, module) : nullptr;
    const char* name = vpi_get_str(vpiFullName, module);
    found.push_back({definition ? definition : "", Instance{module, name ? name : ""}});
    walk(module, found);
  }
}

const std::vector<std::pair<std::string, Instance>>& hierarchy() {
  static std::vector<std::pair<std::string, Instance>> found;
  static bool walked = false;
  if (!walked) {
    walk(nullptr, found);
    walked = true;
  }
  return found;
}

vpiHandle element(const Signal& signal, int index) {
  vpiHandle handle = static_cast<vpiHandle>(signal.handle);
  if (index < 0) return handle;
  vpiHandle word = vpi_handle_by_index(handle, index);
  if (!word) throw Failure("no word " + std::to_string(index) + " in " + signal.name);
  return word;
}
}  // namespace

bool public_access() { return true; }

std::vector<Instance> instances(const std::string& module) {
  std::vector<Instance> result;
  for (const auto& [definition, instance] : hierarchy())
    if (definition == module) result.push_back(instance);

  // Simulators name the root scope differently, so order by the path below it
  auto below_root = [](const Instance& instance) {
    const size_t root = instance.name.find("dky_top.");
    return root == std::string::npos ? instance.name : instance.name.substr(root);
  };
  std::sort(result.begin(), result.end(),
            [&](const Instance& a, const Instance& b) { return below_root(a) < below_root(b); });
  return result;
}

Signal signal(const Instance& instance, const std::string& name) {
  vpiHandle iterator = vpi_iterate(vpiReg, static_cast<vpiHandle>(instance.handle));
  while (iterator) {
    vpiHandle handle = vpi_scan(iterator);
    if (!handle) break;
    const char* own = vpi_get_str(vpiName, handle);
    if (own && name == own) {
      Signal found;
      found.handle = handle;
      found.name = instance.name + "." + name;
      found.width = vpi_get(vpiSize, handle);
      return found;
    }
  }
  throw Failure("no public signal " + name + " in " + instance.name);
}

std::vector<uint32_t> get(const Signal& signal, int index) {
  vpiHandle handle = element(signal, index);
  const int width = vpi_get(vpiSize, handle);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  std::vector<uint32_t> words(size_t((width + 31) / 32));
  for (size_t i = 0; i < words.size(); i++) words[i] = value.value.vector[i].aval;
  return words;
}

void put(const Signal& signal, const std::vector<uint32_t>& value, int index) {
  std::vector<s_vpi_vecval> words;
  for (uint32_t word : value) words.push_back({word, 0});
  s_vpi_value written;
  written.format = vpiVectorVal;
  written.value.vector = words.data();
  vpi_put_value(element(signal, index), &written, nullptr, vpiNoDelay);
}

void flip(const Signal& signal, int bit, int index) {
  std::vector<uint32_t> words = get(signal, index);
  words[size_t(bit / 32)] ^= 1u << (bit % 32);
  put(signal, words, index);
}
#else
bool public_access() { return false; }

static void missing() { throw Failure("the simulator was built without public signal access (--vpi)"); }

std::vector<Instance> instances(const std::string&) {
  missing();
  return {};
}
Signal signal(const Instance&, const std::string&) {
  missing();
  return {};
}
std::vector<uint32_t> get(const Signal&, int) {
  missing();
  return {};
}
void put(const Signal&, const std::vector<uint32_t>&, int) { missing(); }
void flip(const Signal&, int, int) { missing(); }
#endif

}  // namespace review
}  // namespace dky
