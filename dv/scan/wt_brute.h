#pragma once

#include <cstdint>
#include <vector>

#include "wt_image.h"

namespace wt {

// IDs of the keywords that end at each position of a symbol string, by direct comparison.
std::vector<std::vector<uint8_t>> brute_hits(const std::vector<Keyword>& keywords,
                                             const std::vector<uint8_t>& text);

}  // namespace wt
