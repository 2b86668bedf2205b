#include "wt_automaton.h"

#include <algorithm>
#include <deque>
#include <map>

namespace wtm {

// TRIE

void Trie::build(const std::vector<Symbols>& keywords) {
  std::array<int, kSymbols> none;
  none.fill(-1);
  child.assign(1, none);
  depth.assign(1, 0);
  label.assign(1, Symbols());
  std::vector<std::vector<uint8_t>> own(1);

  for (size_t id = 0; id < keywords.size(); id++) {
    const Symbols& word = keywords[id];
    if (word.empty()) continue;
    int node = 0;
    for (uint8_t symbol : word) {
      if (child[node][symbol] < 0) {
        child[node][symbol] = static_cast<int>(child.size());
        child.push_back(none);
        depth.push_back(depth[node] + 1);
        Symbols text = label[node];
        text.push_back(symbol);
        label.push_back(text);
        own.emplace_back();
      }
      node = child[node][symbol];
    }
    own[node].push_back(static_cast<uint8_t>(id));
  }

  // Breadth-first failure links and the complete transition function
  size_t count = child.size();
  fail.assign(count, 0);
  delta.assign(count, none);
  outputs.assign(count, {});
  std::deque<int> queue;
  for (int x = 0; x < kSymbols; x++) {
    int next = child[0][x];
    if (next >= 0) {
      fail[next] = 0;
      delta[0][x] = next;
      queue.push_back(next);
    } else {
      delta[0][x] = 0;
    }
  }
  outputs[0] = own[0];
  while (!queue.empty()) {
    int node = queue.front();
    queue.pop_front();
    outputs[node] = own[node];
    for (uint8_t id : outputs[fail[node]]) outputs[node].push_back(id);
    std::sort(outputs[node].begin(), outputs[node].end());
    outputs[node].erase(std::unique(outputs[node].begin(), outputs[node].end()), outputs[node].end());
    for (int x = 0; x < kSymbols; x++) {
      int next = child[node][x];
      if (next >= 0) {
        fail[next] = delta[fail[node]][x];
        delta[node][x] = next;
        queue.push_back(next);
      } else {
        delta[node][x] = delta[fail[node]][x];
      }
    }
  }
}

// HASH

static uint16_t xorshift16(uint16_t x) {
  x ^= static_cast<uint16_t>(x << 7);
  x ^= static_cast<uint16_t>(x >> 9);
  x ^= static_cast<uint16_t>(x << 8);
  return x;
}

uint16_t hash_mask(int bank, int bit) {
  uint16_t x = bank ? 0xC3E1 : 0x5A17;
  for (int i = 0; i <= bit; i++) x = xorshift16(x);
  return x;
}

uint16_t bucket_hash(int bank, uint16_t state, uint8_t symbol) {
  uint16_t key = static_cast<uint16_t>(((state & 0x3FF) << 6) | (symbol & 0x3F));
  uint16_t bucket = 0;
  for (int i = 0; i < 9; i++) {
    if (__builtin_parity(key & hash_mask(bank, i))) bucket |= static_cast<uint16_t>(1u << i);
  }
  return bucket;
}

// IMAGE

Image::Image() {
  for (auto& list : out) list.fill(-1);
}

uint16_t Image::step(uint16_t state, uint8_t symbol, int previous) const {
  for (int bank = 0; bank < 2; bank++) {
    const auto& ways = bucket[bank][bucket_hash(bank, state, symbol)];
    for (const Way& way : ways) {
      if (way.valid && way.state == state && way.symbol == symbol) return way.next;
    }
  }
  if (previous >= 0 && ((d2_mask[previous] >> symbol) & 1)) {
    uint64_t below = symbol ? (d2_mask[previous] & ((uint64_t(1) << symbol) - 1)) : 0;
    return static_cast<uint16_t>((d2_base[previous] + __builtin_popcountll(below)) & 0x3FF);
  }
  return root[symbol];
}

std::vector<uint8_t> Image::outputs(uint16_t state) const {
  std::vector<uint8_t> ids;
  for (int id : out[state & 0x3FF]) {
    if (id >= 0) ids.push_back(static_cast<uint8_t>(id));
  }
  std::sort(ids.begin(), ids.end());
  ids.erase(std::unique(ids.begin(), ids.end()), ids.end());
  return ids;
}

// BUILD

std::string build_image(const std::vector<Symbols>& keywords, Image* image) {
  if (keywords.size() > kKeywords) return "more than 256 keywords";
  for (const Symbols& word : keywords) {
    if (word.size() > kMaxKeywordSymbols) return "keyword longer than 16 symbols";
    for (uint8_t symbol : word) {
      if (symbol >= kSymbols) return "symbol above 63";
    }
  }
  Trie trie;
  trie.build(keywords);
  int nodes = static_cast<int>(trie.child.size());
  if (nodes > kStates) return "more than 1024 states (" + std::to_string(nodes) + ")";
  for (int node = 0; node < nodes; node++) {
    if (trie.outputs[node].size() > kOutputs) return "more than 4 outputs in a state";
  }

  // State numbers: root, depth 1 in symbol order, depth-2 blocks per first symbol, the rest
  *image = Image();
  std::vector<int> number(nodes, -1);
  number[0] = 0;
  int next_number = 1;
  for (int x = 0; x < kSymbols; x++) {
    int node = trie.child[0][x];
    if (node >= 0) number[node] = next_number++;
  }
  for (int p = 0; p < kSymbols; p++) {
    int first = trie.child[0][p];
    if (first < 0) continue;
    uint64_t mask = 0;
    for (int x = 0; x < kSymbols; x++) {
      if (trie.child[first][x] >= 0) mask |= uint64_t(1) << x;
    }
    if (!mask) continue;
    image->d2_mask[p] = mask;
    image->d2_base[p] = static_cast<uint16_t>(next_number);
    for (int x = 0; x < kSymbols; x++) {
      int node = trie.child[first][x];
      if (node >= 0) number[node] = next_number++;
    }
  }
  std::vector<int> order(nodes);
  for (int node = 0; node < nodes; node++) order[node] = node;
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return trie.depth[a] < trie.depth[b]; });
  for (int node : order) {
    if (number[node] < 0) number[node] = next_number++;
  }
  image->states = next_number;

  for (int x = 0; x < kSymbols; x++) image->root[x] = static_cast<uint16_t>(number[trie.delta[0][x]]);
  for (int node = 0; node < nodes; node++) {
    int k = 0;
    for (uint8_t id : trie.outputs[node]) image->out[number[node]][k++] = id;
  }

  // Stored transitions: every transition into a state of depth three or more
  struct Item {
    uint16_t state;
    uint8_t symbol;
    uint16_t next;
    int bucket[2];
  };
  std::vector<Item> items;
  for (int node = 0; node < nodes; node++) {
    if (trie.depth[node] < 2) continue;
    for (int x = 0; x < kSymbols; x++) {
      int target = trie.delta[node][x];
      if (trie.depth[target] < 3) continue;
      Item item;
      item.state = static_cast<uint16_t>(number[node]);
      item.symbol = static_cast<uint8_t>(x);
      item.next = static_cast<uint16_t>(number[target]);
      item.bucket[0] = bucket_hash(0, item.state, item.symbol);
      item.bucket[1] = kBankBuckets + bucket_hash(1, item.state, item.symbol);
      items.push_back(item);
    }
  }
  if (items.size() > kStoredLimit) {
    return "more than 4096 stored transitions (" + std::to_string(items.size()) + ")";
  }
  image->stored = static_cast<int>(items.size());

  // Placement as a capacitated bipartite matching, breadth-first augmenting paths
  const int buckets = 2 * kBankBuckets;
  std::vector<std::vector<int>> held(buckets);
  std::vector<int> where(items.size(), -1);
  for (size_t i = 0; i < items.size(); i++) {
    std::vector<int> parent_bucket(buckets, -2);  // -1 marks a start bucket
    std::vector<int> parent_item(buckets, -1);
    std::deque<int> queue;
    for (int b : items[i].bucket) {
      if (parent_bucket[b] == -2) {
        parent_bucket[b] = -1;
        queue.push_back(b);
      }
    }
    int found = -1;
    while (!queue.empty() && found < 0) {
      int b = queue.front();
      queue.pop_front();
      if (held[b].size() < kWays) {
        found = b;
        break;
      }
      for (int j : held[b]) {
        int other = items[j].bucket[0] == b ? items[j].bucket[1] : items[j].bucket[0];
        if (parent_bucket[other] == -2) {
          parent_bucket[other] = b;
          parent_item[other] = j;
          queue.push_back(other);
        }
      }
    }
    if (found < 0) return "no bucket placement for the stored transitions";
    int b = found;
    while (parent_bucket[b] != -1) {
      int j = parent_item[b];
      int from = parent_bucket[b];
      held[from].erase(std::find(held[from].begin(), held[from].end(), j));
      held[b].push_back(j);
      where[j] = b;
      b = from;
    }
    held[b].push_back(static_cast<int>(i));
    where[i] = b;
  }
  for (int b = 0; b < buckets; b++) {
    int bank = b / kBankBuckets;
    int index = b % kBankBuckets;
    int way = 0;
    for (int j : held[b]) {
      Way& slot = image->bucket[bank][index][way++];
      slot.valid = true;
      slot.state = items[j].state;
      slot.symbol = items[j].symbol;
      slot.next = items[j].next;
    }
  }
  return "";
}

std::vector<TableRecord> image_records(const Image& image) {
  std::vector<TableRecord> records;
  for (int x = 0; x < kSymbols; x++) {
    if (image.root[x]) records.push_back({kTableRoot, static_cast<uint16_t>(x), image.root[x]});
  }
  for (int p = 0; p < kSymbols; p++) {
    if (image.d2_mask[p]) records.push_back({kTableD2, static_cast<uint16_t>(2 * p), image.d2_mask[p]});
    if (image.d2_base[p]) {
      records.push_back({kTableD2, static_cast<uint16_t>(2 * p + 1), image.d2_base[p]});
    }
  }
  for (int bank = 0; bank < 2; bank++) {
    for (int b = 0; b < kBankBuckets; b++) {
      for (int w = 0; w < kWays; w++) {
        const Way& way = image.bucket[bank][b][w];
        if (!way.valid) continue;
        uint64_t data = (uint64_t(1) << 26) | (uint64_t(way.state & 0x3FF) << 16) |
                        (uint64_t(way.symbol & 0x3F) << 10) | (way.next & 0x3FF);
        records.push_back({kTableBucket, static_cast<uint16_t>(bank * 2048 + b * 4 + w), data});
      }
    }
  }
  for (int s = 0; s < kStates; s++) {
    uint64_t data = 0;
    for (int k = 0; k < kOutputs; k++) {
      if (image.out[s][k] >= 0) data |= (uint64_t(0x100) | uint64_t(image.out[s][k])) << (9 * k);
    }
    if (data) records.push_back({kTableOutput, static_cast<uint16_t>(s), data});
  }
  return records;
}

std::vector<std::vector<uint8_t>> scan_windows(const Image& image, const Symbols& text) {
  int length = static_cast<int>(text.size());
  std::vector<std::vector<uint8_t>> result(length);
  for (int window = 0; 16 * window < length; window++) {
    int report = 16 * window;
    int start = window ? report - 15 : 0;
    int stop = std::min(report + 15, length - 1);
    uint16_t state = 0;
    for (int pos = start; pos <= stop; pos++) {
      int previous = pos == start ? -1 : text[pos - 1];
      state = image.step(state, text[pos], previous);
      if (pos >= report) result[pos] = image.outputs(state);
    }
  }
  return result;
}

}  // namespace wtm
