#!/usr/bin/env python3
"""Writes fadd_vectors.txt: FP32 sums from Berkeley SoftFloat (softfloatpy).

Each line is 'x v sum' in hex. The first 64 lines form one chain that starts at
1.0, so line i+1's x is line i's sum; the rest are random and special operands.
NaN results are written as the default quiet NaN 0x7FC00000, as the interface
specification requires. Run: python3 dv/tests/cases/gen_fadd_vectors.py
"""
import pathlib
import random

import softfloatpy as sf

DEFAULT_NAN = 0x7FC00000
SPECIAL = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
           0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
           0x3F800000, 0xBF800000, 0x33800000, 0x4B800000, 0xCB800000, 0x34000000]


def to_f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def fadd(x, v):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    result = sf.f32_add(to_f32(x), to_f32(v))
    if result.is_nan():
        return DEFAULT_NAN
    return int.from_bytes(result.to_bytes(), "big")


def main():
    rng = random.Random(7)
    lines = []
    x = 0x3F800000
    chain = [(rng.getrandbits(1) << 31) | (rng.randint(118, 134) << 23) | rng.getrandbits(23)
             for _ in range(40)] + SPECIAL[:20]
    chain += [0x3F800000, 0xBF800000, 0x00000001, 0x80000001]
    for v in chain[:64]:
        total = fadd(x, v)
        lines.append((x, v, total))
        x = total
    for _ in range(2000):
        a = rng.choice(SPECIAL) if rng.random() < 0.2 else rng.getrandbits(32)
        b = rng.choice(SPECIAL) if rng.random() < 0.2 else rng.getrandbits(32)
        if rng.random() < 0.3:
            b = (a ^ 0x80000000) if rng.random() < 0.5 else (a + rng.randint(-3, 3)) & 0xFFFFFFFF
        lines.append((a, b, fadd(a, b)))
    out = pathlib.Path(__file__).with_name("fadd_vectors.txt")
    out.write_text("".join(f"{a:08x} {b:08x} {c:08x}\n" for a, b, c in lines))


if __name__ == "__main__":
    main()
