#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace wtm {

constexpr int kSymbols = 64;
constexpr int kStates = 1024;
constexpr int kBankBuckets = 512;
constexpr int kWays = 4;
constexpr int kOutputs = 4;
constexpr int kKeywords = 256;
constexpr int kMaxKeywordSymbols = 16;
constexpr int kStoredLimit = 4096;

using Symbols = std::vector<uint8_t>;

// Table ids of the table-write stream
enum TableId : uint8_t {
  kTableMap = 0,
  kTableRoot = 1,
  kTableD2 = 2,
  kTableBucket = 3,
  kTableOutput = 4,
  kTableRule = 5,
  kTableTdesc = 6,
  kTableTdata = 7,
  kTableCommit = 15,
};

struct TableRecord {
  uint8_t table;
  uint16_t addr;
  uint64_t data;
};

struct Way {
  bool valid = false;
  uint16_t state = 0;
  uint8_t symbol = 0;
  uint16_t next = 0;
};

// Trie over the keyword set with failure links and the complete transition function
struct Trie {
  std::vector<std::array<int, kSymbols>> child;  // -1 when absent
  std::vector<std::array<int, kSymbols>> delta;  // complete transition function
  std::vector<int> fail;
  std::vector<int> depth;
  std::vector<Symbols> label;                     // string of each node
  std::vector<std::vector<uint8_t>> outputs;      // keyword ids that are suffixes, sorted

  void build(const std::vector<Symbols>& keywords);  // index = keyword id, empty = unused
  int step(int node, uint8_t symbol) const { return delta[node][symbol]; }
};

// Stored image tables of one copy, as the table-write records describe them
struct Image {
  std::array<uint16_t, kSymbols> root{};
  std::array<uint64_t, kSymbols> d2_mask{};
  std::array<uint16_t, kSymbols> d2_base{};
  std::array<std::array<std::array<Way, kWays>, kBankBuckets>, 2> bucket{};
  std::array<std::array<int, kOutputs>, kStates> out{};  // keyword id or -1
  int states = 1;
  int stored = 0;

  Image();
  // Step rule of the image: buckets, then the depth-2 map, then the root row
  uint16_t step(uint16_t state, uint8_t symbol, int previous) const;
  // Union of the output list of a state
  std::vector<uint8_t> outputs(uint16_t state) const;
};

uint16_t hash_mask(int bank, int bit);
uint16_t bucket_hash(int bank, uint16_t state, uint8_t symbol);

// Numbers the trie's states, places the stored transitions and fills the tables. Returns an
// empty string, or the limit the set breaks.
std::string build_image(const std::vector<Symbols>& keywords, Image* image);

// Table-write records for an image written over a zeroed shadow copy (non-zero entries only)
std::vector<TableRecord> image_records(const Image& image);

// Result lists of one headline scanned in windows of 16 reported positions with a 15-symbol
// warm-up, stepping the image tables the way the scan array does
std::vector<std::vector<uint8_t>> scan_windows(const Image& image, const Symbols& text);

}  // namespace wtm
