#include "wt_brute.h"

#include <algorithm>

namespace wt {

std::vector<std::vector<uint8_t>> brute_hits(const std::vector<Keyword>& keywords,
                                             const std::vector<uint8_t>& text) {
  std::vector<std::vector<uint8_t>> hits(text.size());
  for (size_t end = 0; end < text.size(); ++end) {
    for (const Keyword& kw : keywords) {
      const size_t len = kw.symbols.size();
      if (len == 0 || len > end + 1) continue;
      if (std::equal(kw.symbols.begin(), kw.symbols.end(), text.begin() + (end + 1 - len))) {
        hits[end].push_back(kw.id);
      }
    }
    std::sort(hits[end].begin(), hits[end].end());
    hits[end].erase(std::unique(hits[end].begin(), hits[end].end()), hits[end].end());
  }
  return hits;
}

}  // namespace wt
