#!/usr/bin/env python3
import argparse
import random
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np
import softfloatpy as sf

SEED = 20261220
RANDOM_PAIRS = 400

# name: (exponent bits, fraction bits, softfloat class)
FORMATS = {
    "f16": (5, 10, sf.Float16),
    "bf16": (8, 7, sf.BFloat16),
    "f32": (8, 23, sf.Float32),
    "f64": (11, 52, sf.Float64),
}

FLAG_BITS = [
    (sf.ExceptionFlag.INEXACT, 0x01),
    (sf.ExceptionFlag.UNDERFLOW, 0x02),
    (sf.ExceptionFlag.OVERFLOW, 0x04),
    (sf.ExceptionFlag.INFINITE, 0x08),
    (sf.ExceptionFlag.INVALID, 0x10),
]


# FORMAT HELPERS
def width(fmt):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    return 1 + exp_bits + frac_bits


def bias(fmt):
    return (1 << (FORMATS[fmt][0] - 1)) - 1


def to_sf(fmt, bits):
    return FORMATS[fmt][2].from_bytes(bits.to_bytes(width(fmt) // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(fmt, bits):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    exp_mask = (1 << exp_bits) - 1
    return (bits >> frac_bits) & exp_mask == exp_mask and bits & ((1 << frac_bits) - 1) != 0


def is_snan(fmt, bits):
    return is_nan(fmt, bits) and not (bits >> (FORMATS[fmt][1] - 1)) & 1


def is_inf(fmt, bits):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    return bits & ((1 << (exp_bits + frac_bits)) - 1) == ((1 << exp_bits) - 1) << frac_bits


def value_of(fmt, bits):
    """Exact value of a finite encoding."""
    exp_bits, frac_bits, _ = FORMATS[fmt]
    sign = -1 if bits >> (exp_bits + frac_bits) else 1
    biased = (bits >> frac_bits) & ((1 << exp_bits) - 1)
    frac = bits & ((1 << frac_bits) - 1)
    if biased == 0:
        return sign * Fraction(frac) * Fraction(2) ** (1 - bias(fmt) - frac_bits)
    return sign * Fraction(frac | 1 << frac_bits) * Fraction(2) ** (biased - bias(fmt) - frac_bits)


def softfloat_flags():
    flags = 0
    raised = sf.get_exception_flags()
    for flag, bit in FLAG_BITS:
        if raised & flag:
            flags |= bit
    return flags


def run_softfloat(function, *args):
    sf.set_exception_flags(0)
    result = function(*args)
    return from_sf(result), softfloat_flags()


# EXACT ROUNDING, TININESS AFTER ROUNDING
def round_half_even(quotient):
    floor = quotient.numerator // quotient.denominator
    rest = quotient - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2):
        floor += 1
    return floor, rest != 0


def exponent_of(magnitude):
    exp = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exp > magnitude:
        exp -= 1
    elif Fraction(2) ** (exp + 1) <= magnitude:
        exp += 1
    return exp


def round_exact(fmt, value):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    sign_bit = 1 << (exp_bits + frac_bits)
    sign = sign_bit if value < 0 else 0
    magnitude = abs(value)
    emin = 1 - bias(fmt)
    emax = bias(fmt)
    exp = exponent_of(magnitude)

    unit = Fraction(2) ** (max(exp, emin) - frac_bits)
    kept, inexact = round_half_even(magnitude / unit)
    rounded = kept * unit
    unbounded, _ = round_half_even(magnitude / Fraction(2) ** (exp - frac_bits))
    tiny = unbounded * Fraction(2) ** (exp - frac_bits) < Fraction(2) ** emin

    flags = 0x01 if inexact else 0
    if inexact and tiny:
        flags |= 0x02
    if rounded >= Fraction(2) ** (emax + 1):
        return sign | ((1 << exp_bits) - 1) << frac_bits, flags | 0x05
    if rounded < Fraction(2) ** emin:
        return sign | kept, flags
    rounded_exp = exponent_of(rounded)
    significand = rounded / Fraction(2) ** (rounded_exp - frac_bits)
    return sign | (rounded_exp + bias(fmt)) << frac_bits | (int(significand) - (1 << frac_bits)), flags


# SoftFloat has no bfloat16 add, so finite BF16 sums are rounded here from the exact sum.
def add_bf16(a, b):
    special = (is_nan("bf16", a) or is_nan("bf16", b) or is_inf("bf16", a) or is_inf("bf16", b))
    total = None if special else value_of("bf16", a) + value_of("bf16", b)
    if special or total == 0:
        # Widening is exact, so the f32 sum of specials and zeros narrows unchanged. A
        # signaling operand raises invalid in the widening.
        wide_a, flags_a = run_softfloat(sf.bf16_to_f32, to_sf("bf16", a))
        wide_b, flags_b = run_softfloat(sf.bf16_to_f32, to_sf("bf16", b))
        wide, flags = run_softfloat(sf.f32_add, to_sf("f32", wide_a), to_sf("f32", wide_b))
        narrow, _ = run_softfloat(sf.f32_to_bf16, to_sf("f32", wide))
        return narrow, flags | flags_a | flags_b
    return round_exact("bf16", total)


# SECOND OPINION FROM NUMPY AND ML-DTYPES
NUMPY_TYPES = {"f16": np.float16, "bf16": ml_dtypes.bfloat16, "f32": np.float32, "f64": np.float64}
UINT_TYPES = {16: np.uint16, 32: np.uint32, 64: np.uint64}
checked = {"numpy": 0, "exact": 0}


def numpy_value(fmt, bits):
    return np.array([bits], dtype=UINT_TYPES[width(fmt)]).view(NUMPY_TYPES[fmt])[0]


def numpy_bits(fmt, value):
    return int(np.array([value], dtype=NUMPY_TYPES[fmt]).view(UINT_TYPES[width(fmt)])[0])


def check_numpy(fmt, expected, value):
    if is_nan(fmt, expected):
        return
    got = numpy_bits(fmt, value)
    assert got == expected, f"{fmt}: numpy/ml-dtypes gives {got:x}, softfloat {expected:x}"
    checked["numpy"] += 1


def cross_check_add(fmt, a, b, result, flags):
    if is_nan(fmt, result) or is_inf(fmt, a) or is_inf(fmt, b):
        return
    total = value_of(fmt, a) + value_of(fmt, b)
    if total != 0:
        exact = round_exact(fmt, total)
        assert exact == (result, flags), f"add {fmt} {a:x} {b:x}: {exact} vs {result:x} {flags:x}"
        checked["exact"] += 1
    if fmt == "f64":
        return
    # an f64 sum of two narrower values is exact, so numpy rounds it once
    if fmt in ("f16", "f32") or abs(total) < Fraction(2) ** 120:
        wide = np.float64(numpy_value(fmt, a)) + np.float64(numpy_value(fmt, b))
        if Fraction(float(wide)) == total:
            if fmt == "bf16" and Fraction(float(np.float32(wide))) != total:
                return
            source = np.float32(wide) if fmt == "bf16" else wide
            check_numpy(fmt, result, np.array([source]).astype(NUMPY_TYPES[fmt])[0])


# OPERAND SETS
def special_values(fmt):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    sign = 1 << (exp_bits + frac_bits)
    exp_mask = (1 << exp_bits) - 1
    one = bias(fmt) << frac_bits
    values = [
        0,
        1,
        (1 << frac_bits) - 1,
        1 << frac_bits,
        one,
        one | 1,
        one | 1 << (frac_bits - 1),
        (exp_mask - 1) << frac_bits | ((1 << frac_bits) - 1),
        exp_mask << frac_bits,
        exp_mask << frac_bits | 1 << (frac_bits - 1),
        exp_mask << frac_bits | 1 << (frac_bits - 1) | 5,
        exp_mask << frac_bits | 1,
        exp_mask << frac_bits | (1 << (frac_bits - 1)) - 1,
    ]
    return values + [value | sign for value in values]


def random_finite(rng, fmt, exp_low=None, exp_high=None):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    low = 0 if exp_low is None else exp_low
    high = (1 << exp_bits) - 2 if exp_high is None else exp_high
    biased = rng.randint(low, high)
    return rng.getrandbits(1) << (exp_bits + frac_bits) | biased << frac_bits | rng.getrandbits(frac_bits)


def add_pairs(rng, fmt):
    exp_bits, frac_bits, _ = FORMATS[fmt]
    sign = 1 << (exp_bits + frac_bits)
    specials = special_values(fmt)
    pairs = [(a, b) for a in specials for b in specials]
    for _ in range(RANDOM_PAIRS):
        a = random_finite(rng, fmt)
        pick = rng.randrange(4)
        if pick == 0:
            b = random_finite(rng, fmt)
        elif pick == 1:
            # close exponents, often opposite signs: cancellation
            exp = (a >> frac_bits) & ((1 << exp_bits) - 1)
            b = random_finite(rng, fmt, max(exp - 2, 0), min(exp + 2, (1 << exp_bits) - 2))
        elif pick == 2:
            # addend near half an ulp: ties and sticky bits
            exp = (a >> frac_bits) & ((1 << exp_bits) - 1)
            shifted = max(exp - frac_bits - 1, 0)
            b = rng.getrandbits(1) << (exp_bits + frac_bits) | shifted << frac_bits | rng.choice(
                [0, 1, rng.getrandbits(frac_bits)])
        else:
            # subnormal range
            a = random_finite(rng, fmt, 0, 2)
            b = random_finite(rng, fmt, 0, 2)
        pairs.append((a, b))
    # overflow and the tie at the top of the range
    largest = ((1 << exp_bits) - 2) << frac_bits | ((1 << frac_bits) - 1)
    half_ulp = ((1 << exp_bits) - 2 - frac_bits - 1) << frac_bits
    pairs += [(largest, largest), (largest, half_ulp), (largest | sign, half_ulp | sign),
              (largest, half_ulp | 1), (largest, half_ulp - 1)]
    return pairs


def add_cases(rng):
    lines = []
    for fmt in ("f16", "bf16", "f32", "f64"):
        for a, b in add_pairs(rng, fmt):
            if fmt == "bf16":
                result, flags = add_bf16(a, b)
            else:
                function = getattr(sf, f"{fmt}_add")
                result, flags = run_softfloat(function, to_sf(fmt, a), to_sf(fmt, b))
            cross_check_add(fmt, a, b, result, flags)
            lines.append(f"add_{fmt} {a:x} {b:x} {result:x} {flags:02x}")
    return lines


def convert_operands(rng, source, target):
    exp_bits, frac_bits, _ = FORMATS[source]
    target_bias = bias(target)
    target_frac = FORMATS[target][1]
    operands = special_values(source)
    if width(source) < width(target):
        operands += [rng.getrandbits(width(source)) for _ in range(RANDOM_PAIRS)]
        return operands
    # narrowing: target's whole range, its subnormals, overflow, and ties at the target's ulp
    low = max(bias(source) - target_bias - target_frac - 3, 0)
    high = min(bias(source) + target_bias + 2, (1 << exp_bits) - 2)
    for _ in range(RANDOM_PAIRS):
        value = random_finite(rng, source, low, high)
        if rng.randrange(3) == 0:
            drop = frac_bits - target_frac
            value &= ~((1 << drop) - 1)
            value |= rng.choice([1 << (drop - 1), (1 << (drop - 1)) + 1, (1 << (drop - 1)) - 1])
        operands.append(value)
    return operands


CONVERSIONS = [
    ("f16", "f32", sf.f16_to_f32),
    ("bf16", "f32", sf.bf16_to_f32),
    ("f32", "f64", sf.f32_to_f64),
    ("f64", "f32", sf.f64_to_f32),
    ("f32", "f16", sf.f32_to_f16),
    ("f32", "bf16", sf.f32_to_bf16),
]


def convert_cases(rng):
    lines = []
    for source, target, function in CONVERSIONS:
        for value in convert_operands(rng, source, target):
            result, flags = run_softfloat(function, to_sf(source, value))
            if not is_nan(source, value):
                if not is_inf(source, value):
                    exact = round_exact(target, value_of(source, value)) if value_of(
                        source, value) != 0 else None
                    if exact is not None:
                        assert exact == (result, flags), f"{source}->{target} {value:x}"
                        checked["exact"] += 1
                check_numpy(target, result,
                            np.array([numpy_value(source, value)]).astype(NUMPY_TYPES[target])[0])
            lines.append(f"cvt_{source}_{target} {value:x} 0 {result:x} {flags:02x}")
    return lines


def minmax_reference(fmt, a, b, is_max):
    if is_nan(fmt, a) or is_nan(fmt, b):
        flags = 0x10 if is_snan(fmt, a) or is_snan(fmt, b) else 0
        canonical, _ = run_softfloat(getattr(sf, f"{fmt}_add"), to_sf(fmt, a), to_sf(fmt, b))
        return canonical, flags
    less = FORMATS[fmt][2].lt_quiet(to_sf(fmt, a), to_sf(fmt, b))
    equal = FORMATS[fmt][2].eq(to_sf(fmt, a), to_sf(fmt, b))
    sign_bit = 1 << (width(fmt) - 1)
    if equal and a != b:
        # +0 and -0
        a_first = bool(a & sign_bit) != is_max
    else:
        a_first = less != is_max
    return (a if a_first or (equal and a == b) else b), 0


def minmax_cases(rng):
    lines = []
    for fmt in ("f32", "f64"):
        for a, b in add_pairs(rng, fmt):
            for name, is_max in (("min", False), ("max", True)):
                result, flags = minmax_reference(fmt, a, b, is_max)
                # numpy leaves the order of +0 and -0 open
                if not is_nan(fmt, result) and value_of(fmt, a) != value_of(fmt, b):
                    function = np.maximum if is_max else np.minimum
                    check_numpy(fmt, result, function(numpy_value(fmt, a), numpy_value(fmt, b)))
                lines.append(f"{name}_{fmt} {a:x} {b:x} {result:x} {flags:02x}")
    return lines


def write_table(path, lines):
    header = [
        "# generated by dv/model/gen_fp_cases.py from softfloatpy and ml-dtypes, do not edit",
        "# op a b result flags (hex; flags nv=10 dz=08 of=04 uf=02 nx=01)",
    ]
    path.write_text("\n".join(header + lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests" / "cases"))
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    np.seterr(over="ignore")
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(SEED)
    tables = {"fp_add.txt": add_cases(rng), "fp_cvt.txt": convert_cases(rng),
              "fp_minmax.txt": minmax_cases(rng)}
    for name, lines in tables.items():
        write_table(out / name, lines)
        print(f"{name}: {len(lines)} cases")
    print(f"cross-checked: {checked['exact']} against exact sums, {checked['numpy']} against numpy/ml-dtypes")


if __name__ == "__main__":
    main()
