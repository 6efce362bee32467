#pragma once

#include <cstdint>
#include <vector>

typedef unsigned __int128 u128;
typedef __int128 s128;

namespace ref {

inline uint64_t sext32(uint64_t v) { return (uint64_t)(int64_t)(int32_t)(uint32_t)v; }

// mul_op: 0 MUL, 1 MULH, 2 MULHSU, 3 MULHU
inline uint64_t mul(int op, bool word, uint64_t a, uint64_t b) {
  switch (op) {
    case 0:
      if (word) return sext32((uint32_t)a * (uint32_t)b);
      return a * b;
    case 1:
      return (uint64_t)((u128)((s128)(int64_t)a * (s128)(int64_t)b) >> 64);
    case 2:
      return (uint64_t)((u128)((s128)(int64_t)a * (s128)(u128)b) >> 64);
    default:
      return (uint64_t)(((u128)a * (u128)b) >> 64);
  }
}

// div_op: 0 DIV, 1 DIVU, 2 REM, 3 REMU
inline uint64_t div(int op, bool word, uint64_t a, uint64_t b) {
  if (word) {
    int32_t sa = (int32_t)(uint32_t)a;
    int32_t sb = (int32_t)(uint32_t)b;
    uint32_t ua = (uint32_t)a;
    uint32_t ub = (uint32_t)b;
    switch (op) {
      case 0:
        if (sb == 0) return ~0ull;
        if (sa == INT32_MIN && sb == -1) return sext32((uint32_t)sa);
        return sext32((uint32_t)(sa / sb));
      case 1:
        if (ub == 0) return ~0ull;
        return sext32(ua / ub);
      case 2:
        if (sb == 0) return sext32(ua);
        if (sa == INT32_MIN && sb == -1) return 0;
        return sext32((uint32_t)(sa % sb));
      default:
        if (ub == 0) return sext32(ua);
        return sext32(ua % ub);
    }
  }
  int64_t sa = (int64_t)a;
  int64_t sb = (int64_t)b;
  switch (op) {
    case 0:
      if (sb == 0) return ~0ull;
      if (sa == INT64_MIN && sb == -1) return a;
      return (uint64_t)(sa / sb);
    case 1:
      if (b == 0) return ~0ull;
      return a / b;
    case 2:
      if (sb == 0) return a;
      if (sa == INT64_MIN && sb == -1) return 0;
      return (uint64_t)(sa % sb);
    default:
      if (b == 0) return a;
      return a % b;
  }
}

// pmp, evaluated byte by byte
struct PmpConfig {
  uint8_t cfg[8];
  uint64_t addr[8];  // pmpaddr register values, 54 bits
};

inline bool pmp_byte_match(const PmpConfig& p, int i, u128 byte) {
  int mode = (p.cfg[i] >> 3) & 3;
  if (byte >= ((u128)1 << 56)) return false;
  u128 lo, hi;
  if (mode == 1) {
    lo = i == 0 ? 0 : (u128)p.addr[i - 1] << 2;
    hi = (u128)p.addr[i] << 2;
  } else if (mode == 2) {
    lo = (u128)p.addr[i] << 2;
    hi = lo + 4;
  } else if (mode == 3) {
    int ones = 0;
    while (ones < 54 && ((p.addr[i] >> ones) & 1)) ones++;
    u128 size = (u128)1 << (ones + 3);
    lo = ((u128)p.addr[i] << 2) & ~(size - 1);
    hi = lo + size;
  } else {
    return false;
  }
  return byte >= lo && byte < hi;
}

enum PmpOutcome { PMP_NO_ACCESS, PMP_NO_MATCH, PMP_PARTIAL, PMP_MACHINE_OPEN, PMP_ALLOWED,
                  PMP_DENIED, PMP_OUTCOMES };

// priv: 3 machine, 0 user; mode receives the deciding entry's address mode
inline PmpOutcome pmp_decide(const PmpConfig& p, uint64_t addr, int size, bool r, bool w, bool x,
                             int priv, int& mode) {
  mode = 0;
  if (!r && !w && !x) return PMP_NO_ACCESS;
  int bytes = 1 << size;
  for (int i = 0; i < 8; i++) {
    int matched = 0;
    for (int k = 0; k < bytes; k++) {
      if (pmp_byte_match(p, i, (u128)addr + k)) matched++;
    }
    if (matched == 0) continue;
    mode = (p.cfg[i] >> 3) & 3;
    if (matched != bytes) return PMP_PARTIAL;
    bool locked = (p.cfg[i] >> 7) & 1;
    if (priv == 3 && !locked) return PMP_MACHINE_OPEN;
    if (r && !(p.cfg[i] & 1)) return PMP_DENIED;
    if (w && !(p.cfg[i] & 2)) return PMP_DENIED;
    if (x && !(p.cfg[i] & 4)) return PMP_DENIED;
    return PMP_ALLOWED;
  }
  return PMP_NO_MATCH;
}

inline bool pmp_fault(PmpOutcome outcome, int priv) {
  switch (outcome) {
    case PMP_NO_MATCH:
      return priv != 3;
    case PMP_PARTIAL:
    case PMP_DENIED:
      return true;
    default:
      return false;
  }
}

// rvc expansion from the quadrant tables, rv64c without f or d
struct Field {
  int hi;      // halfword bit range
  int lo;
  int dest;    // immediate bit receiving halfword bit lo
};

inline uint32_t gather(uint16_t h, const std::vector<Field>& fields) {
  uint32_t imm = 0;
  for (const Field& f : fields) {
    for (int b = f.lo; b <= f.hi; b++) {
      imm |= (uint32_t)((h >> b) & 1) << (f.dest + (b - f.lo));
    }
  }
  return imm;
}

inline int32_t sign_extend(uint32_t v, int bits) {
  return (int32_t)(v << (32 - bits)) >> (32 - bits);
}

inline uint32_t i_type(int32_t imm, int rs1, int f3, int rd, int opc) {
  return ((uint32_t)(imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
inline uint32_t s_type(int32_t imm, int rs2, int rs1, int f3) {
  return ((uint32_t)((imm >> 5) & 0x7f) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         ((imm & 0x1f) << 7) | 0x23;
}
inline uint32_t r_type(int f7, int rs2, int rs1, int f3, int rd, int opc) {
  return ((uint32_t)f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
inline uint32_t b_type(int32_t imm, int rs2, int rs1, int f3) {
  uint32_t u = (uint32_t)imm;
  return (((u >> 12) & 1) << 31) | (((u >> 5) & 0x3f) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (((u >> 1) & 0xf) << 8) | (((u >> 11) & 1) << 7) | 0x63;
}
inline uint32_t j_type(int32_t imm, int rd) {
  uint32_t u = (uint32_t)imm;
  return (((u >> 20) & 1) << 31) | (((u >> 1) & 0x3ff) << 21) | (((u >> 11) & 1) << 20) |
         (((u >> 12) & 0xff) << 12) | (rd << 7) | 0x6f;
}
inline uint32_t u_type(int32_t imm20, int rd, int opc) {
  return ((uint32_t)(imm20 & 0xfffff) << 12) | (rd << 7) | opc;
}

enum { LOAD = 0x03, OP_IMM = 0x13, OP_IMM_32 = 0x1b, OP = 0x33, LUI = 0x37, OP_32 = 0x3b,
       JALR = 0x67 };

// Returns false for an illegal or reserved halfword.
inline bool rvc_expand(uint16_t h, uint32_t& out) {
  int quadrant = h & 3;
  int funct3 = (h >> 13) & 7;
  int rd = (h >> 7) & 31;  // also rs1
  int rs2 = (h >> 2) & 31;
  int rdp = 8 + ((h >> 2) & 7);   // rd' and rs2'
  int rs1p = 8 + ((h >> 7) & 7);  // rs1' and rd'
  int32_t ci = sign_extend(gather(h, {{12, 12, 5}, {6, 2, 0}}), 6);
  uint32_t shamt = gather(h, {{12, 12, 5}, {6, 2, 0}});
  out = 0;

  if (quadrant == 0) {
    switch (funct3) {
      case 0: {
        uint32_t imm = gather(h, {{12, 11, 4}, {10, 7, 6}, {6, 6, 2}, {5, 5, 3}});
        if (imm == 0) return false;
        out = i_type(imm, 2, 0, rdp, OP_IMM);
        return true;
      }
      case 2:
        out = i_type(gather(h, {{12, 10, 3}, {6, 6, 2}, {5, 5, 6}}), rs1p, 2, rdp, LOAD);
        return true;
      case 3:
        out = i_type(gather(h, {{12, 10, 3}, {6, 5, 6}}), rs1p, 3, rdp, LOAD);
        return true;
      case 6:
        out = s_type(gather(h, {{12, 10, 3}, {6, 6, 2}, {5, 5, 6}}), rdp, rs1p, 2);
        return true;
      case 7:
        out = s_type(gather(h, {{12, 10, 3}, {6, 5, 6}}), rdp, rs1p, 3);
        return true;
      default:
        return false;
    }
  }

  if (quadrant == 1) {
    switch (funct3) {
      case 0:
        out = i_type(ci, rd, 0, rd, OP_IMM);
        return true;
      case 1:
        if (rd == 0) return false;
        out = i_type(ci, rd, 0, rd, OP_IMM_32);
        return true;
      case 2:
        out = i_type(ci, 0, 0, rd, OP_IMM);
        return true;
      case 3:
        if (rd == 2) {
          int32_t imm = sign_extend(
              gather(h, {{12, 12, 9}, {6, 6, 4}, {5, 5, 6}, {4, 3, 7}, {2, 2, 5}}), 10);
          if (imm == 0) return false;
          out = i_type(imm, 2, 0, 2, OP_IMM);
        } else {
          if (ci == 0) return false;
          out = u_type(ci, rd, LUI);
        }
        return true;
      case 4: {
        int sel = (h >> 10) & 3;
        if (sel == 0) {
          out = i_type((int32_t)shamt, rs1p, 5, rs1p, OP_IMM);
        } else if (sel == 1) {
          out = i_type((int32_t)(shamt | 0x400), rs1p, 5, rs1p, OP_IMM);
        } else if (sel == 2) {
          out = i_type(ci, rs1p, 7, rs1p, OP_IMM);
        } else {
          int sub = (h >> 5) & 3;
          bool wide = (h >> 12) & 1;
          if (!wide) {
            static const int f3[4] = {0, 4, 6, 7};
            out = r_type(sub == 0 ? 0x20 : 0, rdp, rs1p, f3[sub], rs1p, OP);
          } else {
            if (sub >= 2) return false;
            out = r_type(sub == 0 ? 0x20 : 0, rdp, rs1p, 0, rs1p, OP_32);
          }
        }
        return true;
      }
      case 5: {
        int32_t imm = sign_extend(gather(h, {{12, 12, 11}, {11, 11, 4}, {10, 9, 8}, {8, 8, 10},
                                             {7, 7, 6}, {6, 6, 7}, {5, 3, 1}, {2, 2, 5}}),
                                  12);
        out = j_type(imm, 0);
        return true;
      }
      default: {
        int32_t imm = sign_extend(
            gather(h, {{12, 12, 8}, {11, 10, 3}, {6, 5, 6}, {4, 3, 1}, {2, 2, 5}}), 9);
        out = b_type(imm, 0, rs1p, funct3 == 6 ? 0 : 1);
        return true;
      }
    }
  }

  if (quadrant == 2) {
    switch (funct3) {
      case 0:
        out = i_type((int32_t)shamt, rd, 1, rd, OP_IMM);
        return true;
      case 2:
        if (rd == 0) return false;
        out = i_type(gather(h, {{12, 12, 5}, {6, 4, 2}, {3, 2, 6}}), 2, 2, rd, LOAD);
        return true;
      case 3:
        if (rd == 0) return false;
        out = i_type(gather(h, {{12, 12, 5}, {6, 5, 3}, {4, 2, 6}}), 2, 3, rd, LOAD);
        return true;
      case 4: {
        bool bit12 = (h >> 12) & 1;
        if (!bit12 && rs2 == 0) {
          if (rd == 0) return false;
          out = i_type(0, rd, 0, 0, JALR);
        } else if (!bit12) {
          out = r_type(0, rs2, 0, 0, rd, OP);
        } else if (rs2 == 0 && rd == 0) {
          out = 0x00100073;
        } else if (rs2 == 0) {
          out = i_type(0, rd, 0, 1, JALR);
        } else {
          out = r_type(0, rs2, rd, 0, rd, OP);
        }
        return true;
      }
      case 6:
        out = s_type(gather(h, {{12, 9, 2}, {8, 7, 6}}), rs2, 2, 2);
        return true;
      case 7:
        out = s_type(gather(h, {{12, 10, 3}, {9, 7, 6}}), rs2, 2, 3);
        return true;
      default:
        return false;
    }
  }
  return false;
}

}  // namespace ref
