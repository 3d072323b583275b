#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vdky_fifo.h"
#include "verilated.h"

namespace {

constexpr unsigned kDepth = 5;
constexpr unsigned kWidthMask = 0xFFF;
constexpr int kCycles = 200000;

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto fifo = std::make_unique<Vdky_fifo>(context.get());
  std::mt19937 rng(1);
  std::deque<unsigned> model;
  int errors = 0;

  // RESET
  fifo->clk = 0;
  fifo->rst_n = 0;
  fifo->fifo_push = 0;
  fifo->fifo_pop = 0;
  fifo->eval();

  // One edge in reset, so that the checker's first sampled cycle is a reset cycle
  fifo->clk = 1;
  fifo->eval();
  fifo->clk = 0;
  fifo->eval();
  fifo->rst_n = 1;
  fifo->eval();

  for (int cycle = 0; cycle < kCycles && errors < 10; ++cycle) {
    // Bias the mix every few thousand cycles so that both ends are reached
    const unsigned push_percent = (cycle / 4000) % 2 ? 70 : 30;
    const bool push = model.size() < kDepth && rng() % 100 < push_percent;
    const bool pop = !model.empty() && rng() % 100 < 100 - push_percent;
    const unsigned data = rng() & kWidthMask;

    // COMPARE
    if (fifo->fifo_count != model.size() || fifo->fifo_empty != model.empty() ||
        fifo->fifo_full != (model.size() == kDepth) ||
        (!model.empty() && fifo->fifo_head != model.front())) {
      std::printf("cycle %d: count %u head %03x, expected count %zu head %03x\n", cycle,
                  fifo->fifo_count, fifo->fifo_head, model.size(),
                  model.empty() ? 0u : model.front());
      ++errors;
    }

    // CLOCK
    fifo->fifo_push = push;
    fifo->fifo_push_data = data;
    fifo->fifo_pop = pop;
    fifo->clk = 1;
    fifo->eval();
    context->timeInc(1);
    fifo->clk = 0;
    fifo->eval();
    context->timeInc(1);

    if (pop) model.pop_front();
    if (push) model.push_back(data);
  }

  fifo->final();
  std::printf("%s fifo: %d cycles, %d errors\n", errors ? "FAIL" : "PASS", kCycles, errors);
  return errors ? EXIT_FAILURE : EXIT_SUCCESS;
}
