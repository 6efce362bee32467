#!/usr/bin/env python3
"""Random RV64IMAC instruction streams for the top-level tests.

One assembly file per seed. The program fills a DTCM buffer, loads every
register with a random 64-bit value and then runs N random instructions:
ALU and ALU-immediate forms with the W forms, LUI and AUIPC, the M extension
with division by zero and overflow operands, loads and stores of every size
and AMOs and LR/SC on the buffer, short forward branches and jumps, and
compressed forms. main returns 0, so the program ends through cw_exit as the
other top-level programs do. Expected values come from Spike.

    python3 dv/tests/gen_random.py --seed 1 -o dv/tests/cases/top/random_1.S
"""
import argparse
import random
import sys

BUF_LO = 0x80018000  # buffer for loads, stores and atomics
BUF_HI = 0x80019000  # exclusive
BASE = 8  # s0 points into the buffer, so the compressed loads and stores can use it
SP = 2
GP = 3  # saved and restored around the stream, crt0 addresses tohost through gp

# random destinations: everything but sp and the buffer base
DEST = [r for r in range(1, 32) if r not in (SP, BASE)]
# compressed register set x8..x15 without the base
CDEST = [r for r in range(9, 16)]
SRC = list(range(0, 32))

R_OPS = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
         "addw", "subw", "sllw", "srlw", "sraw"]
I_OPS = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SH_OPS = ["slli", "srli", "srai"]
SHW_OPS = ["slliw", "srliw", "sraiw"]
M_OPS = ["mul", "mulh", "mulhsu", "mulhu", "mulw", "div", "divu", "rem", "remu",
         "divw", "divuw", "remw", "remuw"]
DIV_OPS = ["div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
AMOS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu", "amomaxu"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]


def x(r):
    return f"x{r}"


class Gen:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.base = 0x80018800
        self.label = 0
        self.lines = []

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f".Lr{self.label}"

    def value(self):
        rng = self.rng
        kind = rng.randrange(8)
        if kind == 0:
            return rng.choice([0, 1, -1, 0x7FFFFFFFFFFFFFFF, -0x8000000000000000,
                               0x7FFFFFFF, -0x80000000, 0xFFFFFFFF, 0x80000000])
        if kind == 1:
            return rng.randrange(-64, 64)
        return rng.getrandbits(64) - (1 << 63)

    def dst(self):
        return self.rng.choice(DEST)

    def src(self):
        return self.rng.choice(SRC)

    def addr(self, size):
        # naturally aligned offset from the base that stays inside the buffer
        lo = max(-2048, BUF_LO - self.base)
        hi = min(2047, BUF_HI - size - self.base)
        off = self.rng.randrange(lo, hi + 1)
        return off - (off % size)  # base is 8-aligned, round towards lo keeps it in range

    # one instruction (or a short group) of each kind
    def alu(self):
        rng = self.rng
        kind = rng.randrange(5)
        if kind == 0:
            self.emit(f"{rng.choice(R_OPS)} {x(self.dst())}, {x(self.src())}, {x(self.src())}")
        elif kind == 1:
            imm = rng.choice([rng.randrange(-2048, 2048), rng.randrange(-32, 32), 0, -1, 2047, -2048])
            self.emit(f"{rng.choice(I_OPS)} {x(self.dst())}, {x(self.src())}, {imm}")
        elif kind == 2:
            self.emit(f"{rng.choice(SH_OPS)} {x(self.dst())}, {x(self.src())}, {rng.randrange(64)}")
        elif kind == 3:
            self.emit(f"{rng.choice(SHW_OPS)} {x(self.dst())}, {x(self.src())}, {rng.randrange(32)}")
        else:
            op = rng.choice(["lui", "auipc"])
            self.emit(f"{op} {x(self.dst())}, {rng.randrange(1 << 20):#x}")

    def muldiv(self):
        rng = self.rng
        kind = rng.randrange(10)
        op = rng.choice(M_OPS)
        if kind == 0:
            # divide by zero
            self.emit(f"{rng.choice(DIV_OPS)} {x(self.dst())}, {x(self.src())}, x0")
        elif kind == 1:
            # signed overflow, most negative by -1
            a, b = rng.sample(DEST, 2)
            op = rng.choice(["div", "rem", "divw", "remw", "divu", "remuw"])
            most_negative = -0x80000000 if op.endswith("w") else -0x8000000000000000
            self.emit(f"li {x(a)}, {most_negative}")
            self.emit(f"li {x(b)}, -1")
            self.emit(f"{op} {x(self.dst())}, {x(a)}, {x(b)}")
        else:
            self.emit(f"{op} {x(self.dst())}, {x(self.src())}, {x(self.src())}")

    def memory(self):
        rng = self.rng
        kind = rng.randrange(10)
        if kind == 0:
            # move the base within the buffer
            self.base = rng.randrange(BUF_LO, BUF_HI - 256, 8)
            self.emit(f"li {x(BASE)}, {self.base:#x}")
        elif kind < 5:
            op, size = rng.choice(LOADS)
            self.emit(f"{op} {x(self.dst())}, {self.addr(size)}({x(BASE)})")
        else:
            op, size = rng.choice(STORES)
            self.emit(f"{op} {x(self.src())}, {self.addr(size)}({x(BASE)})")

    def atomic(self):
        rng = self.rng
        width = rng.choice(["w", "d"])
        size = 4 if width == "w" else 8
        ptr = self.dst()
        self.emit(f"addi {x(ptr)}, {x(BASE)}, {self.addr(size)}")
        kind = rng.randrange(4)
        order = rng.choice(["", "", ".aq", ".rl", ".aqrl"])
        if kind < 2:
            rd = self.dst()
            self.emit(f"{rng.choice(AMOS)}.{width}{order} {x(rd)}, {x(self.src())}, ({x(ptr)})")
        elif kind == 2:
            # lr, a little arithmetic, sc to the same address: succeeds
            rd = rng.choice([r for r in DEST if r != ptr])
            self.emit(f"lr.{width}{order} {x(rd)}, ({x(ptr)})")
            for _ in range(rng.randrange(3)):
                a = rng.choice([r for r in DEST if r != ptr])
                self.emit(f"addi {x(a)}, {x(self.src())}, {rng.randrange(-2048, 2048)}")
            self.emit(f"sc.{width}{order} {x(self.dst())}, {x(self.src())}, ({x(ptr)})")
        else:
            # sc with no reservation, or after an lr to another address: fails
            if rng.randrange(2):
                other = rng.choice([r for r in DEST if r != ptr])
                self.emit(f"addi {x(other)}, {x(BASE)}, {self.addr(size)}")
                rd = rng.choice([r for r in DEST if r != ptr])
                self.emit(f"lr.{width} {x(rd)}, ({x(other)})")
            self.emit(f"sc.{width} {x(self.dst())}, {x(self.src())}, ({x(ptr)})")

    def control(self):
        rng = self.rng
        target = self.new_label()
        kind = rng.randrange(8)
        if kind < 3:
            self.emit(f"{rng.choice(BRANCHES)} {x(self.src())}, {x(self.src())}, {target}")
        elif kind == 3:
            self.emit(f"jal {x(self.dst())}, {target}")
        elif kind == 4:
            reg = self.dst()
            self.emit(f"la {x(reg)}, {target}")
            self.emit(f"jalr {x(self.dst())}, 0({x(reg)})")
        elif kind == 5:
            self.emit(f"c.{rng.choice(['beqz', 'bnez'])} {x(rng.choice(range(8, 16)))}, {target}")
        elif kind == 6:
            self.emit(f"c.j {target}")
        else:
            reg = self.dst()
            self.emit(f"la {x(reg)}, {target}")
            self.emit(f"c.{rng.choice(['jr', 'jalr'])} {x(reg)}")
        for _ in range(rng.randint(1, 2)):
            rng.choice([self.alu, self.alu, self.muldiv, self.compressed])()
        self.lines.append(f"{target}:")

    def compressed(self):
        rng = self.rng
        kind = rng.randrange(12)
        if kind == 0:
            self.emit(f"c.addi {x(self.dst())}, {rng.choice([i for i in range(-32, 32) if i])}")
        elif kind == 1:
            self.emit(f"c.addiw {x(self.dst())}, {rng.randrange(-32, 32)}")
        elif kind == 2:
            self.emit(f"c.li {x(self.dst())}, {rng.randrange(-32, 32)}")
        elif kind == 3:
            rd = rng.choice([r for r in DEST if r != 2])
            imm = rng.choice(list(range(1, 32)) + list(range(0xFFFE0, 0x100000)))
            self.emit(f"c.lui {x(rd)}, {imm:#x}")
        elif kind == 4:
            self.emit(f"c.{rng.choice(['mv', 'add'])} {x(self.dst())}, {x(rng.randrange(1, 32))}")
        elif kind == 5:
            op = rng.choice(["sub", "xor", "or", "and", "addw", "subw"])
            self.emit(f"c.{op} {x(rng.choice(CDEST))}, {x(rng.randrange(8, 16))}")
        elif kind == 6:
            self.emit(f"c.{rng.choice(['srli', 'srai'])} {x(rng.choice(CDEST))}, {rng.randrange(1, 64)}")
        elif kind == 7:
            self.emit(f"c.andi {x(rng.choice(CDEST))}, {rng.randrange(-32, 32)}")
        elif kind == 8:
            self.emit(f"c.slli {x(self.dst())}, {rng.randrange(1, 64)}")
        else:
            # base-relative compressed loads and stores, offsets 0..124 (w) or 0..248 (d)
            width = rng.choice(["w", "d"])
            size = 4 if width == "w" else 8
            off = rng.randrange(0, 32) * size
            if kind == 9:
                self.emit(f"c.l{width} {x(rng.choice(CDEST))}, {off}({x(BASE)})")
            else:
                self.emit(f"c.s{width} {x(rng.randrange(8, 16))}, {off}({x(BASE)})")

    def body(self, count):
        rng = self.rng
        kinds = [(self.alu, 30), (self.muldiv, 12), (self.memory, 20), (self.atomic, 6),
                 (self.control, 10), (self.compressed, 16)]
        funcs = [k for k, _ in kinds]
        weights = [w for _, w in kinds]
        rvc = True
        for _ in range(count):
            if rng.randrange(40) == 0:
                # stretches of uncompressed encodings, explicit c.* forms stay compressed
                rvc = not rvc
                self.emit(".option rvc" if rvc else ".option norvc")
            func = rng.choices(funcs, weights)[0]
            if func == self.compressed and not rvc:
                self.emit(".option rvc")
                func()
                self.emit(".option norvc")
            elif func == self.control and not rvc:
                self.emit(".option rvc")
                func()
                self.emit(".option norvc")
            else:
                func()
        if not rvc:
            self.emit(".option rvc")

    def program(self, seed, count):
        rng = self.rng
        self.lines.append(f"/* Generated by dv/tests/gen_random.py --seed {seed} --count {count}, "
                          "do not edit by hand. */")
        self.lines += ["  .option rvc", "  .text", "  .globl main", "  .align 2", "main:"]
        self.emit("addi sp, sp, -16")
        self.emit("sd x1, 8(sp)")
        self.emit(f"sd x{GP}, 0(sp)")
        # fill the buffer, so that no load reads the random initial state of the DTCM
        self.emit(f"li x{BASE}, {BUF_LO:#x}")
        self.emit(f"li x5, {BUF_HI:#x}")
        self.emit(f"li x6, {rng.getrandbits(64) | 1:#x}")
        self.emit(f"li x7, {rng.getrandbits(63):#x}")
        self.lines.append(".Lfill:")
        self.emit("sd x7, 0(x8)")
        self.emit("mul x7, x7, x6")
        self.emit("addi x7, x7, 1")
        self.emit("addi x8, x8, 8")
        self.emit("bltu x8, x5, .Lfill")
        # random register values
        for r in DEST:
            self.emit(f"li {x(r)}, {self.value() & ((1 << 64) - 1):#x}")
        self.emit(f"li {x(BASE)}, {self.base:#x}")
        self.body(count)
        self.emit(f"ld x{GP}, 0(sp)")
        self.emit("ld x1, 8(sp)")
        self.emit("addi sp, sp, 16")
        self.emit("li a0, 0")
        self.emit("ret")
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=2000, help="random instructions (2000)")
    parser.add_argument("-o", "--output", help="output file (standard output)")
    args = parser.parse_args()
    text = Gen(args.seed).program(args.seed, args.count)
    if args.output:
        with open(args.output, "w") as out:
            out.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
