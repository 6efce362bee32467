#pragma once

#include <array>
#include <cstdint>

namespace tcm {

constexpr int kBanks = 4;
constexpr int kRows = 2048;
constexpr int kWords = kBanks * kRows;
constexpr int kWordBits = 13;

enum Source { kSrcFetch = 0, kSrcData = 1, kSrcMerge = 2, kSrcWindow = 3, kSrcScrub = 4, kSources = 5 };

enum AmoOp {
  kAmoNone = 0, kAmoSwap = 1, kAmoAdd = 2, kAmoXor = 3, kAmoAnd = 4,
  kAmoOr = 5, kAmoMin = 6, kAmoMax = 7, kAmoMinu = 8, kAmoMaxu = 9
};

inline int popcount(unsigned value) { return __builtin_popcount(value); }

// (72,64) Hsiao code. Data bit columns are the weight-3 bytes in ascending
// order followed by 0x1f rotated left by 0..7; address bit columns are every
// second weight-4 byte with bit 7 set, in ascending order.
class Secded {
 public:
  Secded() {
    int count = 0;
    for (unsigned value = 0; value < 256 && count < 56; ++value)
      if (popcount(value) == 3) data_col_[count++] = static_cast<uint8_t>(value);
    unsigned pattern = 0x1f;
    for (int k = 0; k < 8; ++k) {
      data_col_[56 + k] = static_cast<uint8_t>(pattern);
      pattern = ((pattern << 1) | (pattern >> 7)) & 0xff;
    }
    count = 0;
    int seen = 0;
    for (unsigned value = 128; value < 256 && count < 16; ++value) {
      if (popcount(value) != 4) continue;
      if (seen++ % 2 == 0) addr_col_[count++] = static_cast<uint8_t>(value);
    }
  }

  uint8_t check(uint64_t data, uint32_t fold) const {
    uint8_t result = 0;
    for (int i = 0; i < 64; ++i)
      if ((data >> i) & 1) result ^= data_col_[i];
    for (int j = 0; j < 16; ++j)
      if ((fold >> j) & 1) result ^= addr_col_[j];
    return result;
  }

  struct Decoded {
    uint64_t data;
    bool single;
    bool dbl;
  };

  Decoded decode(uint64_t data, uint8_t check_bits, uint32_t fold) const {
    const uint8_t syndrome = check_bits ^ check(data, fold);
    if (syndrome == 0) return {data, false, false};
    for (int i = 0; i < 64; ++i)
      if (syndrome == data_col_[i]) return {data ^ (1ull << i), true, false};
    if (popcount(syndrome) == 1) return {data, true, false};
    return {data, false, true};
  }

  uint8_t addr_col(int index) const { return addr_col_[index]; }

 private:
  std::array<uint8_t, 64> data_col_{};
  std::array<uint8_t, 16> addr_col_{};
};

struct Codeword {
  uint64_t data = 0;
  uint8_t check = 0;
  bool operator==(const Codeword& other) const { return data == other.data && check == other.check; }
  bool operator!=(const Codeword& other) const { return !(*this == other); }
};

inline uint64_t byte_mask(int size, int offset) {
  const uint64_t bytes = size == 3 ? 0xffull : ((1ull << (1 << size)) - 1) << offset;
  uint64_t mask = 0;
  for (int b = 0; b < 8; ++b)
    if ((bytes >> b) & 1) mask |= 0xffull << (8 * b);
  return mask;
}

inline uint64_t amo_value64(int op, uint64_t a, uint64_t b) {
  switch (op) {
    case kAmoSwap: return b;
    case kAmoAdd: return a + b;
    case kAmoXor: return a ^ b;
    case kAmoAnd: return a & b;
    case kAmoOr: return a | b;
    case kAmoMin: return static_cast<int64_t>(a) < static_cast<int64_t>(b) ? a : b;
    case kAmoMax: return static_cast<int64_t>(a) < static_cast<int64_t>(b) ? b : a;
    case kAmoMinu: return a < b ? a : b;
    case kAmoMaxu: return a < b ? b : a;
    default: return b;
  }
}

inline uint32_t amo_value32(int op, uint32_t a, uint32_t b) {
  switch (op) {
    case kAmoSwap: return b;
    case kAmoAdd: return a + b;
    case kAmoXor: return a ^ b;
    case kAmoAnd: return a & b;
    case kAmoOr: return a | b;
    case kAmoMin: return static_cast<int32_t>(a) < static_cast<int32_t>(b) ? a : b;
    case kAmoMax: return static_cast<int32_t>(a) < static_cast<int32_t>(b) ? b : a;
    case kAmoMinu: return a < b ? a : b;
    case kAmoMaxu: return a < b ? b : a;
    default: return b;
  }
}

// new word after an AMO of the given size on the word holding addr
inline uint64_t amo_apply(int op, int size, int offset, uint64_t old, uint64_t operand) {
  if (size == 3) return amo_value64(op, old, operand);
  const int shift = (offset & 4) * 8;
  const uint32_t a = static_cast<uint32_t>(old >> shift);
  const uint32_t result = amo_value32(op, a, static_cast<uint32_t>(operand));
  return (old & ~(0xffffffffull << shift)) | (static_cast<uint64_t>(result) << shift);
}

class Memory {
 public:
  explicit Memory(int tcm_id) : tcm_id_(tcm_id) {}

  uint32_t fold(int word) const { return (static_cast<uint32_t>(tcm_id_) << kWordBits) | word; }

  void write(int word, uint64_t data, uint64_t flip = 0) {
    words_[word].check = code_.check(data, fold(word));
    words_[word].data = data ^ flip;
  }

  Secded::Decoded read(int word) const {
    return code_.decode(words_[word].data, words_[word].check, fold(word));
  }

  Codeword& raw(int word) { return words_[word]; }
  const Codeword& raw(int word) const { return words_[word]; }
  const Secded& code() const { return code_; }

  void clear_all() {
    for (int w = 0; w < kWords; ++w) write(w, 0);
  }

 private:
  int tcm_id_;
  Secded code_;
  std::array<Codeword, kWords> words_{};
};

}  // namespace tcm
