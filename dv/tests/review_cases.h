// Shared steps of the tests of the open review cases.
#pragma once

#include <string>
#include <utility>
#include <vector>

#include "tests.h"

namespace dky {
namespace realign {

// Physics channels, then shadow channels
std::vector<int> readback_channels(const Params& params);

// Optionally leaves CH_HIT_COUNT and CH_STATUS as read, in the order of the list
int compare_slots(Bench& bench, const std::string& when, const std::vector<int>& indices,
                  std::vector<uint32_t>* hit_counts = nullptr, std::vector<uint32_t>* statuses = nullptr);
int64_t cut(Bench& bench, int phase);
void with_edges_and_pileup(Bench& bench, RunSetup& setup);
void pedestal_sweep(Bench& bench, const std::vector<int>& phases);
void acquisition_cuts(Bench& bench, const std::vector<std::pair<int, int>>& cases);

}  // namespace realign

namespace monitor {

void clear_landings(Bench& bench);

}  // namespace monitor
}  // namespace dky
