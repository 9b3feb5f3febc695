#!/usr/bin/env python3
"""Write operand and expected-result vectors for the floating-point engine testbench.

Expected values come from softfloatpy (Berkeley SoftFloat 3) with its default
rounding, round to nearest even.
"""

import argparse
import os
import random

import softfloatpy as sf

# Main operation codes, as in lv_pkg
FOP_FMA = 1
FOP_ADD = 2
FOP_MUL = 3
FOP_CVT = 4
FOP_LDX = 5
FOP_CMP = 6
FOP_SEL = 7
FOP_ABS = 8
FOP_NEG = 9
FOP_CPYS = 10
FOP_MOV = 11

FCMP_LT = 0
FCMP_LE = 1
FCMP_EQ = 2
FCMP_NONFINITE = 3

FLONG_DIV = 1
FLONG_SQRT = 2

SIGN = 0x8000_0000
MASK = 0xFFFF_FFFF
FRAC_MASK = 0x007F_FFFF
ONE = 0x3F80_0000

ARITH_COUNT = 24000
FMA_COUNT = 30000
CMP_COUNT = 24000
BITOP_COUNT = 2000
LONG_COUNT = 40000

SPECIALS = [
    0x0000_0000, 0x8000_0000,  # zeros
    0x0000_0001, 0x8000_0001,  # smallest subnormals
    0x007F_FFFF, 0x807F_FFFF,  # largest subnormals
    0x0040_0000, 0x0000_0400,  # subnormals with one bit
    0x0080_0000, 0x8080_0000,  # smallest normals
    0x7F7F_FFFF, 0xFF7F_FFFF,  # largest normals
    0x7F80_0000, 0xFF80_0000,  # infinities
    0x7FC0_0000, 0xFFC0_0000,  # quiet NaNs
    0x7FC1_2345, 0xFFFF_FFFF,  # quiet NaNs with payloads
    0x7F80_0001, 0xFF80_0001,  # signalling NaNs
    0x7FA5_A5A5, 0xFFBF_FFFF,  # signalling NaNs with payloads
    0x3F80_0000, 0xBF80_0000,  # one
    0x4000_0000, 0x3F00_0000,  # two, one half
    0x3FFF_FFFF, 0x3F7F_FFFF,  # neighbours of two and one
    0x4B80_0000, 0x3380_0000,  # 2**24, 2**-24
]


def f32(value):
    return sf.Float32.from_bytes(value.to_bytes(4, "big"))


def raw(value):
    return int.from_bytes(value.to_bytes(), "big")


def make(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


class Operands:
    """Draws operands of the classes that the tests need."""

    def __init__(self, rng):
        self.rng = rng

    def bits(self):
        return self.rng.getrandbits(32)

    def sign(self):
        return self.rng.getrandbits(1)

    def frac(self):
        # Mix dense fractions with sparse ones that end in long runs of zeros or ones
        kind = self.rng.randrange(4)
        frac = self.rng.getrandbits(23)
        if kind == 1:
            frac &= ~((1 << self.rng.randrange(24)) - 1) & FRAC_MASK
        elif kind == 2:
            frac |= (1 << self.rng.randrange(24)) - 1
        return frac

    def normal(self, lo=1, hi=254):
        return make(self.sign(), self.rng.randint(lo, hi), self.frac())

    def near(self, centre, spread):
        exp = min(254, max(1, centre + self.rng.randint(-spread, spread)))
        return make(self.sign(), exp, self.frac())

    def subnormal(self):
        kind = self.rng.randrange(4)
        if kind == 0:
            frac = 1 << self.rng.randrange(23)
        else:
            frac = self.frac() or 1
        return make(self.sign(), 0, frac)

    def special(self):
        return self.rng.choice(SPECIALS)

    def any(self):
        pick = self.rng.random()
        if pick < 0.25:
            return self.bits()
        if pick < 0.50:
            return self.normal()
        if pick < 0.75:
            return self.near(127, 24)
        if pick < 0.88:
            return self.subnormal()
        return self.special()


def add_ulps(value, count):
    """Step a finite nonzero value by count units in the last place, keeping its sign."""
    magnitude = (value & ~SIGN) + count
    magnitude = min(max(magnitude, 0), 0x7F7F_FFFF)
    return (value & SIGN) | magnitude


def main_word(op, a=0, b=0, c=0, ext=0, expected=0, neg_a=0, neg_c=0, cmp=0, sticky=0, pred=0, scale=0):
    control = op | (neg_a << 4) | (neg_c << 5) | (cmp << 6) | (sticky << 8) | (pred << 9) | (scale << 12)
    return "%08x%08x%08x%08x%08x%08x" % (control, a, b, c, ext, expected)


def long_word(op, a, b, expected):
    return "%08x%08x%08x%08x" % (op, a, b, expected)


def fma_operands(ops, rng):
    """One (a, b, c) triple from a mix of random and targeted classes."""
    kind = rng.randrange(11)
    if kind == 0:
        return ops.bits(), ops.bits(), ops.bits()
    if kind == 1:
        return ops.any(), ops.any(), ops.any()
    if kind == 2:
        # Cancellation against the rounded product
        a, b = ops.near(127, 20), ops.near(127, 20)
        product = raw(sf.f32_mul(f32(a), f32(b)))
        return a, b, add_ulps(product ^ SIGN, rng.randint(-3, 3))
    if kind == 3:
        # Exact products that cancel exactly
        a = make(ops.sign(), rng.randint(100, 150), rng.getrandbits(11) << 12)
        b = make(ops.sign(), rng.randint(100, 150), rng.getrandbits(11) << 12)
        return a, b, raw(sf.f32_mul(f32(a), f32(b))) ^ SIGN
    if kind == 4:
        # Product tiny against the addend
        c = ops.near(127, 40)
        shift = rng.randint(20, 80)
        return ops.near(127 - shift // 2, 3), ops.near(127 - shift // 2, 3), c
    if kind == 5:
        # Addend tiny against the product
        a, b = ops.near(127, 30), ops.near(127, 30)
        return a, b, ops.near(127 - rng.randint(20, 100), 3)
    if kind == 6:
        # Results near and below the subnormal range
        a = ops.near(63, 12)
        b = ops.near(63 - rng.randint(0, 30), 4)
        c = ops.subnormal() if rng.random() < 0.6 else ops.near(1, 3)
        return a, b, c
    if kind == 7:
        # Subnormal operands against normal ones
        return ops.subnormal(), ops.near(127 + rng.randint(0, 60), 10), ops.any()
    if kind == 10:
        # A short subnormal times a large value, with the addend just under the product
        a = make(ops.sign(), 0, rng.choice([1, 2, 3, 5, rng.getrandbits(8) | 1]))
        b = ops.near(230, 24)
        product_exp = ((b >> 23) & 0xFF) - 150
        return a, b, ops.near(max(1, product_exp + rng.randint(-30, 2)), 0)
    if kind == 8:
        # Overflow to infinity
        return ops.near(200, 20), ops.near(200, 20), ops.near(240, 14)
    # Halfway products: odd significand times 1.5
    a = make(ops.sign(), rng.randint(80, 170), rng.getrandbits(23) | 1)
    b = make(ops.sign(), rng.randint(80, 170), 0x40_0000)
    c = 0 if rng.random() < 0.5 else ops.near(127, 30)
    return a, b, c


def add_operands(ops, rng):
    kind = rng.randrange(8)
    if kind == 0:
        return ops.bits(), ops.bits()
    if kind == 1:
        return ops.any(), ops.any()
    if kind == 2:
        # Near cancellation
        a = ops.any()
        return a, add_ulps(a ^ SIGN, rng.randint(-4, 4))
    if kind == 3:
        # Halfway cases: b is half an ulp of a times an odd factor
        a = ops.near(127, 60)
        exp = (a >> 23) & 0xFF
        gap = rng.randint(24, 26)
        b = make(ops.sign(), max(1, exp - gap), rng.choice([0, 0x40_0000, 0x20_0000, 0x60_0000]))
        return a, b
    if kind == 4:
        return ops.subnormal(), ops.subnormal() if rng.random() < 0.5 else ops.near(1, 2)
    if kind == 5:
        # Far apart exponents
        return ops.near(127, 30), ops.near(127 - rng.randint(20, 60), 2)
    if kind == 6:
        # Overflow
        return ops.near(254, 1), ops.near(253, 2)
    return ops.normal(), ops.normal()


def mul_operands(ops, rng):
    kind = rng.randrange(8)
    if kind == 0:
        return ops.bits(), ops.bits()
    if kind == 1:
        return ops.any(), ops.any()
    if kind == 2:
        # Products around the subnormal range
        a = ops.near(63, 10)
        return a, ops.near(64 - rng.randint(0, 40), 3)
    if kind == 3:
        return ops.subnormal(), ops.near(127 + rng.randint(0, 100), 5)
    if kind == 4:
        # Overflow
        return ops.near(190, 12), ops.near(190, 12)
    if kind == 5:
        # Halfway products
        a = make(ops.sign(), rng.randint(1, 254), rng.getrandbits(23) | 1)
        return a, make(ops.sign(), rng.randint(60, 190), 0x40_0000)
    if kind == 6:
        return ops.near(127, 20), ops.near(127, 20)
    return ops.normal(), ops.normal()


def div_operands(ops, rng):
    kind = rng.randrange(9)
    if kind == 0:
        return ops.bits(), ops.bits()
    if kind == 1:
        return ops.any(), ops.any()
    if kind == 2:
        return ops.special(), ops.any()
    if kind == 3:
        return ops.any(), ops.special()
    if kind == 4:
        # Quotients in and below the subnormal range
        return ops.near(20, 19), ops.near(127 + rng.randint(0, 40), 10)
    if kind == 5:
        # Halfway subnormal quotients: odd subnormal over a power of two
        a = make(ops.sign(), 0, rng.getrandbits(23) | 1)
        return a, make(ops.sign(), rng.randint(127, 130), 0)
    if kind == 6:
        # Overflow
        return ops.near(230, 24), ops.near(20, 19)
    if kind == 7:
        return ops.subnormal(), ops.subnormal()
    return ops.near(127, 20), ops.near(127, 20)


def sqrt_operand(ops, rng):
    kind = rng.randrange(7)
    if kind == 0:
        return ops.bits()
    if kind == 1:
        return ops.any()
    if kind == 2:
        return ops.special()
    if kind == 3:
        return ops.subnormal() & ~SIGN
    if kind == 4:
        # Perfect squares
        root = make(0, rng.randint(64, 190), rng.getrandbits(11) << 12)
        return raw(sf.f32_mul(f32(root), f32(root)))
    if kind == 5:
        # Negative operands
        return ops.any() | SIGN
    return ops.normal() & ~SIGN


def cvt_values(rng):
    """(integer, scale) pairs: the listed integers at every scale, then random ones."""
    pairs = []
    listed = [0, 1, -1, -(2**31), 2**31 - 1, 2**24, 2**24 + 1, 2**24 + 3, -(2**25) - 2, 2**25 + 6]
    for value in listed:
        for scale in range(64):
            pairs.append((value, scale))
    while len(pairs) < ARITH_COUNT:
        width = rng.randint(1, 32)
        value = rng.getrandbits(width)
        if width == 32:
            value -= 2**32 if value >= 2**31 else 0
        elif rng.getrandbits(1):
            value = -value
        pairs.append((value, rng.randrange(64)))
    return pairs


def cmp_operands(ops, rng):
    kind = rng.randrange(6)
    if kind == 0:
        a = ops.any()
        return a, a
    if kind == 1:
        return rng.choice([(0, SIGN), (SIGN, 0), (0, 0), (SIGN, SIGN)])
    if kind == 2:
        a = ops.any()
        return a, add_ulps(a, rng.choice([-1, 1]))
    if kind == 3:
        return ops.special(), ops.any()
    if kind == 4:
        a = ops.any()
        return a, a ^ SIGN
    return ops.any(), ops.any()


def compare(kind, a, b):
    if kind == FCMP_LT:
        return int(sf.f32_lt_quiet(f32(a), f32(b)))
    if kind == FCMP_LE:
        return int(sf.f32_le_quiet(f32(a), f32(b)))
    if kind == FCMP_EQ:
        return int(sf.f32_eq(f32(a), f32(b)))
    return int(sf.f32_is_inf(f32(a)) or sf.f32_is_nan(f32(a)))


def build_main(rng, ops):
    vectors = []

    print("fma: %d vectors" % FMA_COUNT, flush=True)
    for _ in range(FMA_COUNT):
        a, b, c = fma_operands(ops, rng)
        neg_a, neg_c = rng.getrandbits(1), rng.getrandbits(1)
        result = sf.f32_mul_add(f32(a ^ (neg_a << 31)), f32(b), f32(c ^ (neg_c << 31)))
        vectors.append(main_word(FOP_FMA, a, b, c, 0, raw(result), neg_a, neg_c))

    print("add: %d vectors" % ARITH_COUNT, flush=True)
    for _ in range(ARITH_COUNT):
        a, b = add_operands(ops, rng)
        neg_a, neg_c = rng.getrandbits(1), rng.getrandbits(1)
        result = sf.f32_add(f32(a ^ (neg_a << 31)), f32(b ^ (neg_c << 31)))
        vectors.append(main_word(FOP_ADD, a, b, ops.bits(), 0, raw(result), neg_a, neg_c))

    print("mul: %d vectors" % ARITH_COUNT, flush=True)
    for _ in range(ARITH_COUNT):
        a, b = mul_operands(ops, rng)
        neg_a, neg_c = rng.getrandbits(1), rng.getrandbits(1)
        result = sf.f32_mul(f32(a ^ (neg_a << 31)), f32(b))
        vectors.append(main_word(FOP_MUL, a, b, ops.bits(), 0, raw(result), neg_a, neg_c))

    print("cvt: %d vectors" % ARITH_COUNT, flush=True)
    for value, scale in cvt_values(rng):
        converted = sf.i32_to_f32(sf.Int32.from_int(value))
        power = f32(make(0, 127 - scale, 0))
        result = sf.f32_mul(converted, power)
        vectors.append(main_word(FOP_CVT, ops.bits(), ops.bits(), ops.bits(), value & MASK, raw(result), scale=scale))

    print("cmp: %d vectors" % CMP_COUNT, flush=True)
    for _ in range(CMP_COUNT):
        a, b = cmp_operands(ops, rng)
        kind = rng.randrange(4)
        vectors.append(
            main_word(FOP_CMP, a, b, ops.bits(), 0, compare(kind, a, b), cmp=kind,
                      sticky=rng.getrandbits(1), pred=rng.randrange(8)))

    print("sign and move operations: %d vectors each" % BITOP_COUNT, flush=True)
    for _ in range(BITOP_COUNT):
        a, b = ops.any(), ops.any()
        vectors.append(main_word(FOP_ABS, a, b, 0, 0, a & ~SIGN))
        a, b = ops.any(), ops.any()
        vectors.append(main_word(FOP_NEG, a, b, 0, 0, raw(sf.f32_neg(f32(a)))))
        a, b = ops.any(), ops.any()
        vectors.append(main_word(FOP_CPYS, a, b, 0, 0, (a & ~SIGN) | (b & SIGN)))
        a, b = ops.any(), ops.any()
        vectors.append(main_word(FOP_MOV, a, b, 0, 0, a))
        ext = ops.any()
        vectors.append(main_word(FOP_LDX, ops.bits(), ops.bits(), 0, ext, ext))
        # The testbench decides a select from its own copy of the predicates
        vectors.append(main_word(FOP_SEL, ops.any(), ops.any(), 0, 0, 0, pred=rng.randrange(8)))

    rng.shuffle(vectors)
    return vectors


def build_long(rng, ops):
    divides = []
    print("div: %d vectors" % LONG_COUNT, flush=True)
    for a in SPECIALS:
        for b in SPECIALS:
            divides.append(long_word(FLONG_DIV, a, b, raw(sf.f32_div(f32(a), f32(b)))))
    while len(divides) < LONG_COUNT:
        a, b = div_operands(ops, rng)
        divides.append(long_word(FLONG_DIV, a, b, raw(sf.f32_div(f32(a), f32(b)))))

    roots = []
    print("sqrt: %d vectors" % LONG_COUNT, flush=True)
    for a in SPECIALS:
        roots.append(long_word(FLONG_SQRT, a, 0, raw(sf.f32_sqrt(f32(a)))))
    while len(roots) < LONG_COUNT:
        a = sqrt_operand(ops, rng)
        roots.append(long_word(FLONG_SQRT, a, ops.bits(), raw(sf.f32_sqrt(f32(a)))))

    rng.shuffle(divides)
    rng.shuffle(roots)
    return divides, roots


def add_special_grid(vectors):
    """Every pair of listed values through FMA, ADD and MUL, with a few addends."""
    addends = [0x0000_0000, 0x8000_0000, 0x7F80_0000, 0xFF80_0000, 0x7FC0_0000, 0x7F80_0001, ONE, 0x0000_0001]
    for a in SPECIALS:
        for b in SPECIALS:
            vectors.append(main_word(FOP_ADD, a, b, 0, 0, raw(sf.f32_add(f32(a), f32(b)))))
            vectors.append(main_word(FOP_MUL, a, b, 0, 0, raw(sf.f32_mul(f32(a), f32(b)))))
            for c in addends:
                result = sf.f32_mul_add(f32(a), f32(b), f32(c))
                vectors.append(main_word(FOP_FMA, a, b, c, 0, raw(result)))


def write(path, lines):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
        handle.write("\n")
    print("wrote %s (%d vectors)" % (path, len(lines)), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1, help="random seed")
    args = parser.parse_args()

    if sf.get_rounding_mode() != sf.RoundingMode.NEAR_EVEN:
        raise SystemExit("softfloatpy is not in round-to-nearest-even mode")

    rng = random.Random(args.seed)
    ops = Operands(rng)
    main_vectors = build_main(rng, ops)
    add_special_grid(main_vectors)
    divides, roots = build_long(rng, ops)

    os.makedirs(args.out, exist_ok=True)
    write(os.path.join(args.out, "main.hex"), main_vectors)
    write(os.path.join(args.out, "div.hex"), divides)
    write(os.path.join(args.out, "sqrt.hex"), roots)


if __name__ == "__main__":
    main()
