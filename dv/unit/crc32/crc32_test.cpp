#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vdky_crc32_step.h"
#include "verilated.h"

// Prints one frame a line, the words in hex followed by the frame CRC, for
// compare_zlib.py to check against zlib.crc32
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto step = std::make_unique<Vdky_crc32_step>(context.get());
  std::mt19937 rng(3);

  for (int frame = 0; frame < 500; ++frame) {
    const int words = frame < 4 ? frame + 1 : 1 + static_cast<int>(rng() % 40);
    uint32_t state = 0xFFFFFFFFu;
    for (int word = 0; word < words; ++word) {
      const uint32_t value = frame == 0 ? 0x31323334u : static_cast<uint32_t>(rng());
      step->crc_state = state;
      step->crc_word = value;
      step->eval();
      state = step->crc_next;
      std::printf("%08x ", value);
    }
    std::printf("%08x\n", ~state);
  }

  step->final();
  return EXIT_SUCCESS;
}
