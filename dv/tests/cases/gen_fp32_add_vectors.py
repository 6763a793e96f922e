#!/usr/bin/env python3
"""Writes fp32_add_vectors.txt beside this script, with sums from Berkeley SoftFloat.

Usage: gen_fp32_add_vectors.py [output]

Sums use round to nearest even. Every NaN sum is written as the default NaN
0x7fc00000, which is what the design returns, whatever SoftFloat's payload rule.
The output is read with $readmemh by the ALU testbench and line by line by the
top-level testbench: the first word is the vector count, then three words per
vector (a, b, sum). The first vectors form one chain that starts at 1.0, so
each one's a is the sum of the one before.
"""
import pathlib
import random
import sys

import softfloatpy as sf

DEFAULT_NAN = 0x7FC00000
SEED = 20260
RANDOM_COUNT = 3000
CHAIN_LENGTH = 64
SPECIAL = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
           0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
           0x3F800000, 0xBF800000, 0x33800000, 0x4B800000, 0xCB800000, 0x34000000]


def bits_to_f32(value):
    return sf.Float32.from_bytes(value.to_bytes(4, "big"))


def f32_to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(a, b):
    total = sf.f32_add(bits_to_f32(a), bits_to_f32(b))
    if sf.f32_is_nan(total):
        return DEFAULT_NAN
    return f32_to_bits(total)


def pack(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def chain(rng):
    # moderate operands first, so the running sum stays finite for most of the chain
    operands = [pack(rng.getrandbits(1), rng.randint(118, 134), rng.getrandbits(23))
                for _ in range(40)] + SPECIAL[:20] + [0x3F800000, 0xBF800000, 0x00000001,
                                                      0x80000001]
    pairs = []
    running = pack(0, 127, 0)
    for operand in operands[:CHAIN_LENGTH]:
        pairs.append((running, operand))
        running = add(running, operand)
    return pairs


def directed():
    pairs = []
    one = pack(0, 127, 0)
    # signed zeros
    for a in (0x00000000, 0x80000000):
        for b in (0x00000000, 0x80000000):
            pairs.append((a, b))
    pairs += [(one, pack(1, 127, 0)), (pack(1, 130, 5), pack(0, 130, 5)),
              (0x00000001, 0x80000001)]
    # infinities and nans
    inf, ninf = 0x7F800000, 0xFF800000
    for special in (inf, ninf, 0x7FC00000, 0x7F800001, 0xFFC12345, 0x7FBFFFFF):
        for other in (one, 0x00000000, 0x80000000, inf, ninf, 0x00000001, 0x7F7FFFFF):
            pairs.append((special, other))
            pairs.append((other, special))
    # overflow to infinity and the largest finite
    pairs += [(0x7F7FFFFF, 0x7F7FFFFF), (0xFF7FFFFF, 0xFF7FFFFF), (0x7F7FFFFF, 0x73800000),
              (0x7F7FFFFF, 0x73000000), (0x7F7FFFFF, 0x72FFFFFF)]
    # subnormals: sums, differences, carry into the normal range, underflow
    pairs += [(0x00000001, 0x00000001), (0x007FFFFF, 0x00000001), (0x007FFFFF, 0x007FFFFF),
              (0x00800000, 0x80000001), (0x00800001, 0x80800000), (0x00400000, 0x00400000),
              (0x00FFFFFF, 0x80800001), (0x01000000, 0x80FFFFFF), (0x00000003, 0x80000001)]
    # rounding ties and near ties
    half_ulp = pack(0, 127 - 24, 0)
    for fraction in (0, 1, 2, 3, 0x7FFFFF, 0x7FFFFE):
        base = pack(0, 127, fraction)
        pairs += [(base, half_ulp), (base, half_ulp + 1), (base, half_ulp - 1),
                  (base | 0x80000000, half_ulp | 0x80000000), (base, half_ulp | 0x80000000)]
    pairs += [(pack(0, 150, 1), pack(0, 126, 0)), (pack(0, 150, 0), pack(0, 126, 0)),
              (pack(0, 151, 1), pack(0, 127, 0)), (pack(0, 151, 3), pack(0, 127, 0))]
    # cancellation over every shift distance
    for distance in range(0, 28):
        pairs.append((pack(0, 140, 0x123456), pack(1, 140 - distance, 0x123455)))
        pairs.append((pack(0, 100, 0), pack(1, 100 - distance, 0x7FFFFF)))
    return pairs


def randomized(rng):
    pairs = []
    for _ in range(RANDOM_COUNT):
        kind = rng.randrange(4)
        if kind == 0:
            a, b = rng.getrandbits(32), rng.getrandbits(32)
        elif kind == 1:
            exponent = rng.randrange(0, 255)
            a = pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
            near = min(254, max(0, exponent + rng.randrange(-3, 4)))
            b = pack(rng.getrandbits(1), near, rng.getrandbits(23))
        elif kind == 2:
            a = pack(rng.getrandbits(1), rng.randrange(0, 3), rng.getrandbits(23))
            b = pack(rng.getrandbits(1), rng.randrange(0, 3), rng.getrandbits(23))
        else:
            exponent = rng.randrange(1, 254)
            a = pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
            b = pack(rng.getrandbits(1), max(0, exponent - rng.randrange(20, 30)),
                     rng.getrandbits(23))
        pairs.append((a, b))
    return pairs


def main():
    here = pathlib.Path(__file__).resolve().parent
    output = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else here / "fp32_add_vectors.txt"
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(SEED)
    pairs = chain(rng) + directed() + randomized(rng)
    lines = [
        "// generated by gen_fp32_add_vectors.py with softfloatpy (Berkeley SoftFloat),",
        "// round to nearest even, every NaN sum written as 7fc00000; do not edit",
        f"// first word: vector count; then a, b, sum per line; the first {CHAIN_LENGTH} form a chain",
        f"{len(pairs):08x}",
    ]
    lines += [f"{a:08x} {b:08x} {add(a, b):08x}" for a, b in pairs]
    output.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
