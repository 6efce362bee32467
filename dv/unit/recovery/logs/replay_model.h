#pragma once

#include <cstdint>
#include <deque>

namespace replay {

constexpr unsigned kDepth = 64;
constexpr unsigned kHigh = 62;
constexpr unsigned kHold = 63;
constexpr unsigned kPosMod = 2 * kDepth;

enum Type { kPlain, kRead, kIrq, kDebug, kEbreak, kException };

inline bool recordable(Type type) { return type == kRead || type == kIrq || type == kDebug; }

struct Entry {
  unsigned pos = 0;
  uint64_t step = 0;
  Type type = kPlain;
  unsigned cause = 0;
  uint64_t value = 0;
};

class Model {
 public:
  unsigned tail = 0;
  unsigned vpos = 0;
  unsigned end = 0;
  unsigned in_flight = 0;
  uint64_t horizon = 0;
  // an event was dropped on a full log since the last validation
  bool lost = false;
  std::deque<Entry> entries;
  // replayed entries not yet taken by the core
  std::deque<Entry> pending;

  static unsigned offset(unsigned from, unsigned to) { return (to + kPosMod - from) % kPosMod; }
  unsigned reserved() const { return unsigned(entries.size()) + in_flight; }
  bool counts(uint64_t step) const { return step >= horizon; }

  void retire(Type type, uint64_t step) {
    if (recordable(type) && counts(step)) in_flight++;
  }

  // an alarm discards retired events that have not been verified
  void discard(Type type, uint64_t step) {
    if (recordable(type) && counts(step)) in_flight--;
  }

  // below the horizon a verified event only advances vpos, returns false when an entry
  // would not land after the last one
  bool verify(Type type, uint64_t step, unsigned cause, uint64_t value) {
    if (!recordable(type)) return true;
    if (!counts(step)) {
      vpos = (vpos + 1) % kPosMod;
      return offset(tail, vpos) <= offset(tail, end);
    }
    in_flight--;
    if (entries.size() == kDepth) {
      lost = true;
      return false;
    }
    const bool in_order = vpos == end;
    entries.push_back({end, step, type, type == kIrq ? cause : 0, type == kRead ? value : 0});
    end = (end + 1) % kPosMod;
    vpos = end;
    return in_order;
  }

  void free(unsigned pos) {
    while (!entries.empty() && entries.front().pos != pos) entries.pop_front();
    tail = pos;
    lost = false;
  }

  void start(unsigned from, uint64_t new_horizon) {
    horizon = new_horizon;
    vpos = from;
    pending.clear();
    for (const Entry& entry : entries) {
      if (offset(from, entry.pos) < offset(from, end)) pending.push_back(entry);
    }
  }

  const Entry* next_read() const {
    for (const Entry& entry : pending) {
      if (entry.type == kRead) return &entry;
    }
    return nullptr;
  }

  const Entry* next_event() const {
    for (const Entry& entry : pending) {
      if (entry.type != kRead) return &entry;
    }
    return nullptr;
  }

  void consume(uint64_t step) {
    for (auto it = pending.begin(); it != pending.end(); ++it) {
      if (it->step == step) {
        pending.erase(it);
        return;
      }
    }
  }

  void reset() {
    tail = 0;
    vpos = 0;
    end = 0;
    in_flight = 0;
    horizon = 0;
    lost = false;
    entries.clear();
    pending.clear();
  }
};

}  // namespace replay
