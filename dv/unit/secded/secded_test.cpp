#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vsecded_bench.h"
#include "verilated.h"

namespace {

// 72-bit code words travel as a 64-bit low part and an 8-bit high part
struct Code {
  uint64_t low;
  uint32_t high;
};

int errors = 0;

void Expect(bool ok, const char* what, int first, int second) {
  if (!ok && ++errors <= 10) std::printf("%s failed (bits %d, %d)\n", what, first, second);
}

Code Flip(Code code, int position) {
  if (position < 64) {
    code.low ^= uint64_t{1} << position;
  } else {
    code.high ^= 1u << (position - 64);
  }
  return code;
}

void CheckWide(Vsecded_bench& bench, std::mt19937_64& rng) {
  const uint64_t data = rng();
  bench.wide_data = data;
  bench.eval();
  const Code clean = {bench.wide_code[0] | (uint64_t{bench.wide_code[1]} << 32),
                      bench.wide_code[2] & 0xFFu};

  auto decode = [&](Code code) {
    bench.wide_code_in[0] = static_cast<uint32_t>(code.low);
    bench.wide_code_in[1] = static_cast<uint32_t>(code.low >> 32);
    bench.wide_code_in[2] = code.high;
    bench.eval();
  };

  decode(clean);
  Expect(bench.wide_decoded == data && !bench.wide_corrected && !bench.wide_uncorrectable,
         "wide clean", -1, -1);

  // SINGLE ERRORS
  for (int position = 0; position < 72; ++position) {
    decode(Flip(clean, position));
    Expect(bench.wide_decoded == data && bench.wide_corrected && !bench.wide_uncorrectable,
           "wide single", position, -1);
  }

  // DOUBLE ERRORS
  for (int sample = 0; sample < 64; ++sample) {
    const int first = static_cast<int>(rng() % 72);
    const int second = static_cast<int>((first + 1 + rng() % 71) % 72);
    const Code bad = Flip(Flip(clean, first), second);
    decode(bad);
    Expect(bench.wide_uncorrectable && !bench.wide_corrected && bench.wide_decoded == bad.low,
           "wide double", first, second);
  }
}

void CheckNarrow(Vsecded_bench& bench, uint32_t data, std::mt19937_64& rng) {
  bench.narrow_data = data;
  bench.eval();
  const uint32_t clean = bench.narrow_code;

  bench.narrow_code_in = clean;
  bench.eval();
  Expect(bench.narrow_decoded == data && !bench.narrow_corrected && !bench.narrow_uncorrectable,
         "narrow clean", -1, -1);

  for (int position = 0; position < 20; ++position) {
    bench.narrow_code_in = clean ^ (1u << position);
    bench.eval();
    Expect(bench.narrow_decoded == data && bench.narrow_corrected && !bench.narrow_uncorrectable,
           "narrow single", position, -1);
  }

  for (int sample = 0; sample < 8; ++sample) {
    const int first = static_cast<int>(rng() % 20);
    const int second = static_cast<int>((first + 1 + rng() % 19) % 20);
    const uint32_t bad = clean ^ (1u << first) ^ (1u << second);
    bench.narrow_code_in = bad;
    bench.eval();
    Expect(bench.narrow_uncorrectable && !bench.narrow_corrected &&
               bench.narrow_decoded == (bad & 0x3FFFu),
           "narrow double", first, second);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto bench = std::make_unique<Vsecded_bench>(context.get());
  std::mt19937_64 rng(7);

  for (int word = 0; word < 2000; ++word) CheckWide(*bench, rng);

  // Every 14-bit value
  for (uint32_t data = 0; data < (1u << 14); ++data) CheckNarrow(*bench, data, rng);

  bench->final();
  std::printf("%s secded: %d errors\n", errors ? "FAIL" : "PASS", errors);
  return errors ? EXIT_FAILURE : EXIT_SUCCESS;
}
