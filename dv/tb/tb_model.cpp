#include <cstring>

#include "tb.h"

namespace {

uint64_t sign_extend(uint64_t value, int bits) {
  uint64_t sign = 1ull << (bits - 1);
  value &= bits >= 64 ? ~0ull : (1ull << bits) - 1;
  return (value ^ sign) - sign;
}

uint64_t bits_of(uint32_t insn, int high, int low) { return (insn >> low) & ((1u << (high - low + 1)) - 1); }

uint64_t size_mask(int size) { return size >= 3 ? ~0ull : (1ull << (8 << size)) - 1; }

}  // namespace

// address and data of the memory access of one instruction, from its encoding and the registers before it
MemoryAccess decode_access(uint32_t insn, const uint64_t *gpr) {
  MemoryAccess access;
  if ((insn & 3) == 3) {
    uint32_t opcode = insn & 0x7F;
    int funct3 = int(bits_of(insn, 14, 12));
    int rs1 = int(bits_of(insn, 19, 15));
    int rs2 = int(bits_of(insn, 24, 20));
    if (opcode == 0x03 && funct3 != 7) {
      access.valid = access.load = true;
      access.size = funct3 & 3;
      access.addr = gpr[rs1] + sign_extend(bits_of(insn, 31, 20), 12);
    } else if (opcode == 0x23 && funct3 < 4) {
      access.valid = access.store = true;
      access.size = funct3;
      access.addr = gpr[rs1] + sign_extend(bits_of(insn, 31, 25) << 5 | bits_of(insn, 11, 7), 12);
      access.data = gpr[rs2] & size_mask(access.size);
    } else if (opcode == 0x2F && (funct3 == 2 || funct3 == 3)) {
      int funct5 = int(bits_of(insn, 31, 27));
      access.valid = true;
      access.size = funct3;
      access.addr = gpr[rs1];
      access.data = gpr[rs2] & size_mask(access.size);
      if (funct5 == 2) {
        access.lr = access.load = true;
      } else if (funct5 == 3) {
        access.sc = access.store = true;
      } else {
        access.amo = access.load = access.store = true;
        access.amo_op = funct5;
      }
    }
    return access;
  }

  // compressed loads and stores
  int quadrant = insn & 3;
  int funct3 = int(bits_of(insn, 15, 13));
  int rs1_short = 8 + int(bits_of(insn, 9, 7));
  int rs2_short = 8 + int(bits_of(insn, 4, 2));
  int rs2_full = int(bits_of(insn, 6, 2));
  if (quadrant == 0 && (funct3 == 2 || funct3 == 6)) {
    access.size = 2;
    access.addr = gpr[rs1_short] + (bits_of(insn, 12, 10) << 3 | bits_of(insn, 6, 6) << 2 | bits_of(insn, 5, 5) << 6);
  } else if (quadrant == 0 && (funct3 == 3 || funct3 == 7)) {
    access.size = 3;
    access.addr = gpr[rs1_short] + (bits_of(insn, 12, 10) << 3 | bits_of(insn, 6, 5) << 6);
  } else if (quadrant == 2 && funct3 == 2) {
    access.size = 2;
    access.addr = gpr[2] + (bits_of(insn, 12, 12) << 5 | bits_of(insn, 6, 4) << 2 | bits_of(insn, 3, 2) << 6);
  } else if (quadrant == 2 && funct3 == 3) {
    access.size = 3;
    access.addr = gpr[2] + (bits_of(insn, 12, 12) << 5 | bits_of(insn, 6, 5) << 3 | bits_of(insn, 4, 2) << 6);
  } else if (quadrant == 2 && funct3 == 6) {
    access.size = 2;
    access.addr = gpr[2] + (bits_of(insn, 12, 9) << 2 | bits_of(insn, 8, 7) << 6);
  } else if (quadrant == 2 && funct3 == 7) {
    access.size = 3;
    access.addr = gpr[2] + (bits_of(insn, 12, 10) << 3 | bits_of(insn, 9, 7) << 6);
  } else {
    return access;
  }
  access.valid = true;
  if (funct3 >= 6) {
    access.store = true;
    access.data = gpr[quadrant == 0 ? rs2_short : rs2_full] & size_mask(access.size);
  } else {
    access.load = true;
  }
  return access;
}

// value an amo writes back, from the old memory value and the register operand
uint64_t amo_result(int op, int size, uint64_t old, uint64_t operand) {
  int bits = 8 << size;
  uint64_t a = sign_extend(old, bits), b = sign_extend(operand, bits);
  uint64_t ua = old & size_mask(size), ub = operand & size_mask(size);
  uint64_t result = 0;
  switch (op) {
    case 0x00: result = a + b; break;
    case 0x01: result = b; break;
    case 0x04: result = a ^ b; break;
    case 0x0C: result = a & b; break;
    case 0x08: result = a | b; break;
    case 0x10: result = int64_t(a) < int64_t(b) ? a : b; break;
    case 0x14: result = int64_t(a) > int64_t(b) ? a : b; break;
    case 0x18: result = ua < ub ? ua : ub; break;
    case 0x1C: result = ua > ub ? ua : ub; break;
    default: result = old; break;
  }
  return result & size_mask(size);
}

// dtcm banks through vpi: the arrays are found by name, the layout by a pattern written through the window
void TcmView::walk(vpiHandle module) {
  const char *def = vpi_get_str(vpiDefName, module);
  if (def && (strcmp(def, "cw_core") == 0 || (strlen(def) > 4 && strcmp(def + strlen(def) - 4, "_chk") == 0))) return;
  const char *scope = vpi_get_str(vpiFullName, module);
  if (!scope || !visited_.insert(scope).second) return;
  static const int kinds[] = {vpiMemory, vpiReg};
  for (int kind : kinds) {
    vpiHandle it = vpi_iterate(kind, module);
    if (!it) continue;
    while (vpiHandle var = vpi_scan(it)) {
      int type = vpi_get(vpiType, var);
      if (type != vpiMemory && type != vpiRegArray) continue;
      vpiHandle words = vpi_iterate(vpiReg, var);
      if (!words) words = vpi_iterate(vpiMemoryWord, var);
      if (!words) continue;
      Array array;
      const char *name = vpi_get_str(vpiFullName, var);
      array.name = name ? name : "";
      while (vpiHandle word = vpi_scan(words)) array.words.push_back(word);
      if (array.words.empty()) continue;
      array.width = vpi_get(vpiSize, array.words[0]);
      if (array.words.size() >= 64 && !seen_.count(array.name)) {
        seen_.insert(array.name);
        arrays_.push_back(array);
      }
    }
  }
  // banks sit in generate scopes, which vpi lists as internal scopes rather than modules
  static const int scopes[] = {vpiModule, vpiInternalScope};
  for (int kind : scopes) {
    vpiHandle children = vpi_iterate(kind, module);
    if (!children) continue;
    while (vpiHandle child = vpi_scan(children)) walk(child);
  }
}

void TcmView::discover() {
  arrays_.clear();
  visited_.clear();
  seen_.clear();
  vpiHandle roots = vpi_iterate(vpiModule, nullptr);
  if (!roots) return;
  while (vpiHandle top = vpi_scan(roots)) walk(top);
}

uint64_t TcmView::field(const Array &array, size_t row, int offset) const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(array.words[row], &value);
  uint64_t result = 0;
  for (int bit = 0; bit < 64; bit++) {
    int position = offset + bit;
    if (position >= array.width) break;
    if ((value.value.vector[position / 32].aval >> (position % 32)) & 1) result |= 1ull << bit;
  }
  return result;
}

std::vector<uint32_t> TcmView::pattern_words() {
  return {0x0000, 0x0001, 0x0002, 0x0003, 0x0004, 0x0005, 0x07FF, 0x0800, 0x1FFF, 0x1234, 0x0AAA, 0x1555, 0x0F0E};
}

uint64_t TcmView::pattern_value(uint32_t word) {
  return 0xC0DE000000000000ull | uint64_t(word) << 20 | (~word & 0xFFFF);
}

bool TcmView::calibrate() {
  layout_ = false;
  struct Location {
    size_t array;
    size_t row;
    int offset;
  };
  std::map<uint64_t, uint32_t> wanted;
  for (uint32_t word : pattern_words()) wanted[pattern_value(word)] = word;
  std::map<uint32_t, Location> found;
  for (size_t a = 0; a < arrays_.size(); a++)
    for (size_t row = 0; row < arrays_[a].words.size(); row++)
      for (int offset = 0; offset + 64 <= arrays_[a].width; offset++) {
        auto hit = wanted.find(field(arrays_[a], row, offset));
        if (hit != wanted.end() && !found.count(hit->second)) found[hit->second] = {a, row, offset};
      }
  if (found.size() != wanted.size()) return false;

  // banks selected by the low or by the high word address bits, rows in order or reversed
  for (int low_select = 1; low_select >= 0; low_select--)
    for (int reversed = 0; reversed < 2; reversed++) {
      size_t bank_array[4] = {~size_t(0), ~size_t(0), ~size_t(0), ~size_t(0)};
      bool consistent = true;
      int offset = found.begin()->second.offset;
      for (const auto &entry : found) {
        uint32_t word = entry.first;
        int bank = low_select ? int(word & 3) : int(word >> 11);
        size_t row = low_select ? word >> 2 : word & 0x7FF;
        if (reversed) row = 0x7FF - row;
        const Location &location = entry.second;
        if (location.row != row || location.offset != offset) consistent = false;
        if (bank_array[bank] != ~size_t(0) && bank_array[bank] != location.array) consistent = false;
        bank_array[bank] = location.array;
      }
      for (size_t array : bank_array)
        if (array == ~size_t(0)) consistent = false;
      if (!consistent) continue;
      low_select_ = low_select;
      reversed_ = reversed;
      offset_ = offset;
      for (int bank = 0; bank < 4; bank++) bank_array_[bank] = bank_array[bank];
      layout_ = true;
      return true;
    }
  return false;
}

bool TcmView::read(uint32_t offset, uint64_t &value) const {
  if (!layout_) return false;
  uint32_t word = (offset >> 3) & 0x1FFF;
  int bank = low_select_ ? int(word & 3) : int(word >> 11);
  size_t row = low_select_ ? word >> 2 : word & 0x7FF;
  if (reversed_) row = 0x7FF - row;
  value = field(arrays_[bank_array_[bank]], row, offset_);
  return true;
}

void TcmView::list(FILE *out) const {
  for (const Array &array : arrays_)
    fprintf(out, "memory %s: %zu x %d\n", array.name.c_str(), array.words.size(), array.width);
  if (layout_)
    fprintf(out, "dtcm: banks by %s word address bits, rows %s, data at bit %d, bank arrays %s %s %s %s\n",
            low_select_ ? "low" : "high", reversed_ ? "reversed" : "in order", offset_,
            arrays_[bank_array_[0]].name.c_str(), arrays_[bank_array_[1]].name.c_str(),
            arrays_[bank_array_[2]].name.c_str(), arrays_[bank_array_[3]].name.c_str());
}
