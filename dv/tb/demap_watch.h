#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

namespace mkb {

// every valid beat at the demapper input: its tag and the decision words of
// its symbols, [pol][lane]
using DemapDecisions = std::array<std::vector<unsigned>, 2>;
void on_demap_input(std::function<void(uint32_t, const DemapDecisions&)> listener);

}  // namespace mkb
