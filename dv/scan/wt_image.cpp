#include "wt_image.h"

#include <algorithm>
#include <deque>
#include <random>

namespace wt {

namespace {

constexpr uint16_t kHashSeed[kBanks] = {0x5a17, 0xc3e1};

uint16_t xorshift16(uint16_t x) {
  x = static_cast<uint16_t>(x ^ (x << 7));
  x = static_cast<uint16_t>(x ^ (x >> 9));
  x = static_cast<uint16_t>(x ^ (x << 8));
  return x;
}

struct Masks {
  uint16_t mask[kBanks][kBucketBits];
  Masks() {
    for (int bank = 0; bank < kBanks; ++bank) {
      uint16_t x = kHashSeed[bank];
      for (int i = 0; i < kBucketBits; ++i) {
        x = xorshift16(x);
        mask[bank][i] = x;
      }
    }
  }
};

const Masks& masks() {
  static const Masks m;
  return m;
}

int parity16(uint16_t v) { return __builtin_parity(v); }

struct Node {
  std::array<int, kSyms> child;
  int fail = 0;
  int depth = 0;
  uint8_t last = 0;  // last symbol of the state string
  std::vector<uint8_t> own;
  std::vector<uint8_t> outs;
  Node() { child.fill(-1); }
};

}  // namespace

uint16_t bucket_hash(int bank, uint16_t state, uint8_t symbol) {
  const uint16_t key = static_cast<uint16_t>(((state & 0x3ff) << kSymBits) | (symbol & 0x3f));
  uint16_t bucket = 0;
  for (int i = 0; i < kBucketBits; ++i) {
    bucket |= static_cast<uint16_t>(parity16(key & masks().mask[bank][i]) << i);
  }
  return bucket;
}

uint32_t pack_way(const Way& way) {
  return (static_cast<uint32_t>(way.valid) << 26) | (static_cast<uint32_t>(way.state & 0x3ff) << 16) |
         (static_cast<uint32_t>(way.symbol & 0x3f) << 10) | (way.next & 0x3ff);
}

bool Image::d2(uint8_t prev, uint8_t sym, uint16_t* state) const {
  const uint64_t mask = d2_mask[prev];
  if (!((mask >> sym) & 1)) return false;
  const uint64_t below = sym == 0 ? 0 : (mask & ((uint64_t{1} << sym) - 1));
  *state = static_cast<uint16_t>(d2_base[prev] + __builtin_popcountll(below));
  return true;
}

uint64_t Image::out_list(uint16_t state) const {
  uint64_t packed = 0;
  if (state >= outputs.size()) return 0;
  const auto& ids = outputs[state];
  for (size_t j = 0; j < ids.size() && j < kOuts; ++j) {
    packed |= (uint64_t{0x100} | ids[j]) << (9 * j);
  }
  return packed;
}

uint16_t Image::hw_step(uint16_t state, uint8_t sym, bool first, bool d2_valid,
                        uint16_t d2_state) const {
  for (int bank = 0; bank < kBanks; ++bank) {
    const auto& bucket = buckets[bank][bucket_hash(bank, state, sym)];
    for (const Way& way : bucket) {
      if (way.valid && way.state == state && way.symbol == sym) return way.next;
    }
  }
  if (!first && d2_valid) return d2_state;
  return root[sym];
}

bool build_image(const std::vector<Keyword>& keywords, Image* image, std::string* error,
                 uint32_t seed, bool self_check) {
  auto fail = [&](const std::string& why) {
    if (error) *error = why;
    return false;
  };
  *image = Image();
  if (keywords.size() > kMaxKeywords) {
    return fail("more than 256 keywords (" + std::to_string(keywords.size()) + ")");
  }

  // trie
  std::vector<Node> nodes(1);
  for (const Keyword& kw : keywords) {
    if (kw.symbols.empty() || kw.symbols.size() > kMaxKeywordSyms) {
      return fail("keyword " + std::to_string(kw.id) + " has " +
                  std::to_string(kw.symbols.size()) + " symbols");
    }
    int n = 0;
    for (uint8_t s : kw.symbols) {
      if (s >= kSyms) return fail("symbol out of range in keyword " + std::to_string(kw.id));
      if (nodes[n].child[s] < 0) {
        Node fresh;
        fresh.depth = nodes[n].depth + 1;
        fresh.last = s;
        nodes[n].child[s] = static_cast<int>(nodes.size());
        nodes.push_back(fresh);
        if (nodes.size() > static_cast<size_t>(kStates)) {
          return fail("more than 1024 states");
        }
      }
      n = nodes[n].child[s];
    }
    if (std::find(nodes[n].own.begin(), nodes[n].own.end(), kw.id) == nodes[n].own.end()) {
      nodes[n].own.push_back(kw.id);
    }
  }

  // breadth-first order, fail links and output lists
  std::vector<int> order;
  std::deque<int> queue;
  order.push_back(0);
  for (int s = 0; s < kSyms; ++s) {
    const int c = nodes[0].child[s];
    if (c >= 0) {
      nodes[c].fail = 0;
      queue.push_back(c);
    }
  }
  while (!queue.empty()) {
    const int n = queue.front();
    queue.pop_front();
    order.push_back(n);
    for (int s = 0; s < kSyms; ++s) {
      const int c = nodes[n].child[s];
      if (c < 0) continue;
      int f = nodes[n].fail;
      while (f != 0 && nodes[f].child[s] < 0) f = nodes[f].fail;
      const int target = nodes[f].child[s];
      nodes[c].fail = (target >= 0 && target != c) ? target : 0;
      queue.push_back(c);
    }
  }
  for (int n : order) {
    auto outs = nodes[n].own;
    if (n != 0) {
      for (uint8_t id : nodes[nodes[n].fail].outs) {
        if (std::find(outs.begin(), outs.end(), id) == outs.end()) outs.push_back(id);
      }
    }
    std::sort(outs.begin(), outs.end());
    if (outs.size() > kOuts) {
      return fail("a state has " + std::to_string(outs.size()) + " outputs, the limit is 4");
    }
    nodes[n].outs = outs;
  }

  // numbering: root 0, depth 1 by symbol, depth 2 by parent and symbol, deeper in BFS order
  std::vector<int> number(nodes.size(), -1);
  int next_number = 1;
  number[0] = 0;
  for (int s = 0; s < kSyms; ++s) {
    const int c = nodes[0].child[s];
    if (c >= 0) number[c] = next_number++;
  }
  for (int p = 0; p < kSyms; ++p) {
    const int parent = nodes[0].child[p];
    if (parent < 0) continue;
    image->d2_base[p] = static_cast<uint16_t>(next_number);
    for (int s = 0; s < kSyms; ++s) {
      const int c = nodes[parent].child[s];
      if (c < 0) continue;
      image->d2_mask[p] |= uint64_t{1} << s;
      number[c] = next_number++;
    }
    if (image->d2_mask[p] == 0) image->d2_base[p] = 0;
  }
  for (int n : order) {
    if (number[n] < 0) number[n] = next_number++;
  }
  const int count = static_cast<int>(nodes.size());
  image->states = count;

  // complete transition function in state numbers
  std::vector<std::array<int, kSyms>> goto_fn(nodes.size());
  for (int n : order) {
    for (int s = 0; s < kSyms; ++s) {
      const int c = nodes[n].child[s];
      if (c >= 0) {
        goto_fn[n][s] = c;
      } else {
        goto_fn[n][s] = (n == 0) ? 0 : goto_fn[nodes[n].fail][s];
      }
    }
  }
  image->delta.assign(count, {});
  image->depth.assign(count, 0);
  image->outputs.assign(count, {});
  std::vector<uint8_t> last_symbol(count, 0);
  for (int n = 0; n < count; ++n) {
    const int num = number[n];
    image->depth[num] = nodes[n].depth;
    image->outputs[num] = nodes[n].outs;
    last_symbol[num] = nodes[n].last;
    for (int s = 0; s < kSyms; ++s) {
      image->delta[num][s] = static_cast<uint16_t>(number[goto_fn[n][s]]);
    }
  }
  for (int s = 0; s < kSyms; ++s) image->root[s] = image->delta[0][s];

  // transitions into depth three or more go to the buckets
  struct Entry {
    uint16_t state;
    uint8_t symbol;
    uint16_t next;
  };
  std::vector<Entry> entries;
  for (int st = 0; st < count; ++st) {
    for (int s = 0; s < kSyms; ++s) {
      const uint16_t t = image->delta[st][s];
      if (image->depth[t] >= 3) {
        entries.push_back({static_cast<uint16_t>(st), static_cast<uint8_t>(s), t});
      }
    }
  }
  image->stored = static_cast<int>(entries.size());
  if (image->stored > kStoredLimit) {
    return fail("bucket overflow: " + std::to_string(image->stored) +
                " stored transitions against 4096 ways");
  }

  // cuckoo placement, random walk eviction
  std::mt19937 rng(seed);
  std::vector<std::array<std::array<int, kWays>, kBankBuckets>> slot(kBanks);
  for (auto& bank : slot) {
    for (auto& bucket : bank) bucket.fill(-1);
  }
  constexpr int kMaxKicks = 2000;
  for (int e = 0; e < static_cast<int>(entries.size()); ++e) {
    int item = e;
    int avoid_bank = -1;
    bool placed = false;
    for (int kick = 0; kick < kMaxKicks && !placed; ++kick) {
      for (int bank = 0; bank < kBanks && !placed; ++bank) {
        if (bank == avoid_bank) continue;
        auto& bucket = slot[bank][bucket_hash(bank, entries[item].state, entries[item].symbol)];
        for (int w = 0; w < kWays; ++w) {
          if (bucket[w] < 0) {
            bucket[w] = item;
            placed = true;
            break;
          }
        }
      }
      if (!placed && avoid_bank >= 0) {
        auto& bucket =
            slot[avoid_bank][bucket_hash(avoid_bank, entries[item].state, entries[item].symbol)];
        for (int w = 0; w < kWays; ++w) {
          if (bucket[w] < 0) {
            bucket[w] = item;
            placed = true;
            break;
          }
        }
      }
      if (placed) break;
      const int bank = (avoid_bank < 0) ? static_cast<int>(rng() % kBanks) : 1 - avoid_bank;
      auto& bucket = slot[bank][bucket_hash(bank, entries[item].state, entries[item].symbol)];
      const int w = static_cast<int>(rng() % kWays);
      std::swap(item, bucket[w]);
      avoid_bank = bank;
    }
    if (!placed) {
      return fail("bucket overflow: cuckoo placement failed at " + std::to_string(e) + " of " +
                  std::to_string(entries.size()) + " stored transitions");
    }
  }
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int b = 0; b < kBankBuckets; ++b) {
      for (int w = 0; w < kWays; ++w) {
        const int item = slot[bank][b][w];
        if (item < 0) continue;
        Way& way = image->buckets[bank][b][w];
        way.valid = true;
        way.state = entries[item].state;
        way.symbol = entries[item].symbol;
        way.next = entries[item].next;
        ++image->bank_load[bank];
      }
    }
  }

  // self-check: the hardware rule gives the complete transition function
  for (int st = 0; st < count && self_check; ++st) {
    for (int s = 0; s < kSyms; ++s) {
      uint16_t d2_state = 0;
      const bool d2_valid = st != 0 && image->d2(last_symbol[st], static_cast<uint8_t>(s), &d2_state);
      if (image->hw_step(static_cast<uint16_t>(st), static_cast<uint8_t>(s), st == 0, d2_valid,
                         d2_state) != image->delta[st][s]) {
        return fail("internal: image does not encode the transition from state " +
                    std::to_string(st));
      }
    }
  }
  return true;
}

std::vector<TableWrite> image_writes(const Image& image, bool with_d2, bool sparse) {
  std::vector<TableWrite> writes;
  for (int s = 0; s < kSyms; ++s) {
    writes.push_back({kTblRoot, static_cast<uint16_t>(s), image.root[s]});
  }
  if (with_d2) {
    for (int s = 0; s < kSyms; ++s) {
      writes.push_back({kTblD2, static_cast<uint16_t>(2 * s), image.d2_mask[s]});
      writes.push_back({kTblD2, static_cast<uint16_t>(2 * s + 1), image.d2_base[s]});
    }
  }
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int b = 0; b < kBankBuckets; ++b) {
      for (int w = 0; w < kWays; ++w) {
        const uint16_t addr = static_cast<uint16_t>(bank * 2048 + b * 4 + w);
        if (sparse && !image.buckets[bank][b][w].valid) continue;
        writes.push_back({kTblBucket, addr, pack_way(image.buckets[bank][b][w])});
      }
    }
  }
  for (int st = 0; st < kStates; ++st) {
    if (sparse && image.out_list(static_cast<uint16_t>(st)) == 0) continue;
    writes.push_back({kTblOutput, static_cast<uint16_t>(st), image.out_list(static_cast<uint16_t>(st))});
  }
  return writes;
}

}  // namespace wt
