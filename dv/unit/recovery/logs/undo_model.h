#pragma once

#include <cstdint>
#include <deque>
#include <vector>

namespace undo {

constexpr unsigned kDepth = 256;
constexpr unsigned kHigh = 254;
constexpr unsigned kPosMod = 2 * kDepth;
constexpr unsigned kAddrBits = 13;

struct Entry {
  unsigned pos = 0;
  uint16_t addr = 0;
  uint64_t data = 0;
};

class Model {
 public:
  unsigned head = 0;
  unsigned tail = 0;
  std::deque<Entry> entries;

  static unsigned offset(unsigned from, unsigned to) { return (to + kPosMod - from) % kPosMod; }
  unsigned occupancy() const { return offset(tail, head); }
  bool high() const { return occupancy() >= kHigh; }
  bool holds(unsigned pos) const { return offset(tail, pos) <= occupancy(); }

  // false when the log would hold more than its depth
  bool append(uint16_t addr, uint64_t data) {
    if (occupancy() >= kDepth) return false;
    entries.push_back({head, addr, data});
    head = (head + 1) % kPosMod;
    return true;
  }

  void free(unsigned pos) {
    while (!entries.empty() && entries.front().pos != pos) entries.pop_front();
    tail = pos;
  }

  std::vector<Entry> unwind(unsigned to) {
    std::vector<Entry> out;
    while (!entries.empty() && offset(to, entries.back().pos) < offset(to, head)) {
      out.push_back(entries.back());
      entries.pop_back();
    }
    head = to;
    return out;
  }

  void reset() {
    head = 0;
    tail = 0;
    entries.clear();
  }
};

}  // namespace undo
