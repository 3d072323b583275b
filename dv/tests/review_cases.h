// Shared steps of the tests of the open review cases.
#pragma once

#include <string>
#include <vector>

#include "tests.h"

namespace dky {
namespace realign {

int compare_slots(Bench& bench, const std::string& when);
int64_t cut(Bench& bench, int phase);
void pedestal_sweep(Bench& bench, const std::vector<int>& phases);
void acquisition_cuts(Bench& bench);

}  // namespace realign

namespace monitor {

void clear_landings(Bench& bench);

}  // namespace monitor
}  // namespace dky
