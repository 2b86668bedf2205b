#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

// Automaton image builder for the scan tables: Aho-Corasick over 64 symbols, depth-2 map,
// cuckoo placement of the deeper transitions over two hashed bucket banks, output lists.
namespace wt {

constexpr int kSyms = 64;
constexpr int kSymBits = 6;
constexpr int kStates = 1024;
constexpr int kStateBits = 10;
constexpr int kBanks = 2;
constexpr int kBankBuckets = 512;
constexpr int kBucketBits = 9;
constexpr int kWays = 4;
constexpr int kOuts = 4;
constexpr int kMaxKeywords = 256;
constexpr int kMaxKeywordSyms = 16;
constexpr int kStoredLimit = kBanks * kBankBuckets * kWays;

// Table identifiers of the table-write stream (wt_table_e)
enum Table : uint8_t {
  kTblMap = 0,
  kTblRoot = 1,
  kTblD2 = 2,
  kTblBucket = 3,
  kTblOutput = 4,
  kTblRule = 5,
  kTblTdesc = 6,
  kTblTdata = 7,
  kTblCommit = 15,
};

struct Keyword {
  std::vector<uint8_t> symbols;  // 1 to 16 symbols, each below 64
  uint8_t id;
};

struct TableWrite {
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

struct Image {
  int states = 1;                                 // used state numbers, root is 0
  std::array<uint16_t, kSyms> root{};             // root row: depth-1 state or 0
  std::array<uint64_t, kSyms> d2_mask{};          // depth-2 successors of each first symbol
  std::array<uint16_t, kSyms> d2_base{};          // state number of the lowest successor
  std::array<std::array<std::array<Way, kWays>, kBankBuckets>, kBanks> buckets{};
  std::vector<std::vector<uint8_t>> outputs;      // keyword IDs per state, at most 4
  std::vector<std::array<uint16_t, kSyms>> delta; // complete transition function
  std::vector<int> depth;                         // per state
  int stored = 0;                                 // transitions placed in buckets
  int bank_load[kBanks] = {0, 0};

  // Depth-2 result of (prev, sym) as the dispatcher computes it from the map.
  bool d2(uint8_t prev, uint8_t sym, uint16_t* state) const;
  // Packed wt_out_list_t of a state (36 bits, entry 0 in bits 8:0).
  uint64_t out_list(uint16_t state) const;
  // One step the way the hardware takes it: buckets, else the depth-2 result, else the root row.
  uint16_t hw_step(uint16_t state, uint8_t sym, bool first, bool d2_valid, uint16_t d2_state) const;
};

// H3 bucket hash of one bank, as in wt_pkg.
uint16_t bucket_hash(int bank, uint16_t state, uint8_t symbol);

// Packed wt_way_t (27 bits: valid, state, symbol, next).
uint32_t pack_way(const Way& way);

// Builds the image of a keyword set. Returns false with a reason when the set exceeds
// 256 keywords, 16 symbols a keyword, 1,024 states, four outputs a state or the buckets.
// With self_check the image is stepped the hardware way against the complete transition
// function for every state and symbol.
bool build_image(const std::vector<Keyword>& keywords, Image* image, std::string* error,
                 uint32_t seed = 1, bool self_check = true);

// Table-write records of an image: root row, depth-2 map (when with_d2), and every way of
// both bucket banks and every output list, so a shadow image is overwritten completely.
// With sparse, only valid ways and non-empty output lists are written, which is enough for
// a shadow image that is still empty after reset.
std::vector<TableWrite> image_writes(const Image& image, bool with_d2 = true,
                                     bool sparse = false);

}  // namespace wt
