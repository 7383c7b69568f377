#!/usr/bin/env python3
"""Writes the pcalc_alu vector files alu_vectors_d{3,12,16}.txt next to this script.

Expected values come from Python integers and are each checked against the decimal module;
--check regenerates in memory and fails if the committed files differ."""
import argparse
import decimal
import pathlib
import random
import sys

WIDTHS = (3, 12, 16)
# One fixed, named seed per width.
VECTOR_SEED_D3 = 3_1218
VECTOR_SEED_D12 = 12_1218
VECTOR_SEED_D16 = 16_1218
SEEDS = {3: VECTOR_SEED_D3, 12: VECTOR_SEED_D12, 16: VECTOR_SEED_D16}
RANDOM_PER_OP = 250
OPS = ("ADD", "SUB", "ADDX", "SUBX", "NINES", "TENS", "PASS", "SHL", "SHR")
SIGN_POSITIVE, SIGN_CARRY, SIGN_NEGATIVE = 0x0, 0x1, 0xE
LINE_FORMAT = "op a b x digit_in result x_out sign C Z N"
CASES_DIR = pathlib.Path(__file__).resolve().parent


def model_int(op, digits, a, b, x, digit_in):
    """Expected (result, x_out, sign, C, Z, N) from Python integers."""
    mod = 10**digits
    carry = negative = False
    x_out = x
    if op == "ADD":
        total = a + b
        carry, result = total >= mod, total % mod
    elif op == "SUB":
        negative, result = a < b, abs(a - b)
    elif op == "ADDX":
        total = x * mod + a + b
        carry, kept = total >= 10 * mod, total % (10 * mod)
        x_out, result = divmod(kept, mod)
    elif op == "SUBX":
        diff = x * mod + a - b
        negative = diff < 0
        x_out, result = divmod(abs(diff), mod)
    elif op == "NINES":
        result = mod - 1 - b
    elif op == "TENS":
        result = (mod - b) % mod
    elif op == "PASS":
        result = b
    elif op == "SHL":
        x_out, result = b // (mod // 10), (b * 10) % mod + digit_in
    else:
        x_out, result = b % 10, digit_in * (mod // 10) + b // 10
    sign = SIGN_NEGATIVE if negative else SIGN_CARRY if carry else SIGN_POSITIVE
    return result, x_out, sign, carry, result == 0, negative


def model_decimal(op, digits, a, b, x, digit_in):
    """The same values through decimal arithmetic, as an independent cross-check."""
    D = decimal.Decimal
    mod = D(10) ** digits
    a, b, x, digit_in = D(a), D(b), D(x), D(digit_in)
    carry = negative = False
    x_out = x
    if op in ("ADD", "ADDX"):
        top = mod if op == "ADD" else mod * 10
        total = (x * mod if op == "ADDX" else D(0)) + a + b
        carry = total.compare(top) >= 0
        kept = total - top if carry else total
        if op == "ADDX":
            x_out = kept // mod
        result = kept - (x_out * mod if op == "ADDX" else D(0))
    elif op in ("SUB", "SUBX"):
        diff = (x * mod if op == "SUBX" else D(0)) + a - b
        negative = diff.is_signed() and not diff.is_zero()
        magnitude = diff.copy_abs()
        if op == "SUBX":
            x_out = magnitude // mod
        result = magnitude - (x_out * mod if op == "SUBX" else D(0))
    elif op == "NINES":
        result = mod - 1 - b
    elif op == "TENS":
        result = (mod - b) % mod
    elif op == "PASS":
        result = b
    elif op == "SHL":
        x_out = b.scaleb(1 - digits).to_integral_value(rounding=decimal.ROUND_FLOOR)
        result = b.scaleb(1) % mod + digit_in
    else:
        x_out = b % 10
        result = digit_in.scaleb(digits - 1) + b.scaleb(-1).to_integral_value(
            rounding=decimal.ROUND_FLOOR)
    sign = SIGN_NEGATIVE if negative else SIGN_CARRY if carry else SIGN_POSITIVE
    return int(result), int(x_out), sign, carry, result.is_zero(), negative


def operand(rng, digits):
    """Uniform values, or digit patterns rich in 0 and 9 that make long carry chains."""
    if rng.random() < 0.5:
        return rng.randrange(10**digits)
    pool = rng.choice(("09", "0129", "89", "0123456789"))
    return int("".join(rng.choice(pool) for _ in range(digits)))


def directed(digits):
    nines, mod = 10**digits - 1, 10**digits
    cases = [
        ("SUB", 0, nines, 0, 0), ("ADD", nines, 1, 0, 0), ("SUB", 5, 5, 0, 0),
        ("SUB", nines, nines, 0, 0), ("SUB", 100, 200, 0, 0), ("SUB", 0, 10, 0, 0),
        ("ADD", nines, nines, 0, 0), ("SUB", 0, 0, 0, 0), ("ADD", 0, 0, 0, 0),
        ("NINES", 0, 0, 0, 0), ("TENS", 0, 0, 0, 0), ("TENS", 0, 1, 0, 0),
        ("TENS", 0, nines, 0, 0), ("ADDX", nines, 1, 9, 0), ("ADDX", nines, nines, 9, 0),
        ("ADDX", 0, 0, 0, 0), ("SUBX", 0, 1, 0, 0), ("SUBX", 0, 1, 1, 0),
        ("SUBX", 0, nines, 9, 0), ("SUBX", nines, nines, 0, 0), ("SUB", mod // 10, 1, 0, 0),
    ]
    # A carry generated in digit k and propagated through every digit above it.
    for k in range(digits):
        cases.append(("ADD", nines - 10**k + 1, 10**k, 0, 0))
        cases.append(("SUB", 10**k, 10**k + 1, 0, 0))
    for digit_in in range(10):
        cases.append(("SHL", 0, nines, 0, digit_in))
        cases.append(("SHR", 0, nines, 0, digit_in))
    return cases


def build(digits):
    rng = random.Random(SEEDS[digits])
    cases = directed(digits)
    for op in OPS:
        for _ in range(RANDOM_PER_OP):
            cases.append((op, operand(rng, digits), operand(rng, digits), rng.randrange(10),
                          rng.randrange(10)))
    lines = [f"# Generated by tests/cases/gen_alu_vectors.py (seed VECTOR_SEED_D{digits} = "
             f"{SEEDS[digits]}); DIGITS = {digits}; do not edit.",
             f"# {LINE_FORMAT}",
             "# a, b, result: packed BCD, most significant digit first; x, digit_in, x_out, "
             "sign: one hex digit; C Z N: 0 or 1"]
    for op, a, b, x, digit_in in cases:
        expected = model_int(op, digits, a, b, x, digit_in)
        cross = model_decimal(op, digits, a, b, x, digit_in)
        if expected != cross:
            sys.exit(f"decimal disagrees: {op} D={digits} a={a} b={b} x={x} in={digit_in}: "
                     f"int {expected} decimal {cross}")
        result, x_out, sign, carry, zero, negative = expected
        lines.append(f"{op} {a:0{digits}d} {b:0{digits}d} {x:X} {digit_in:X} "
                     f"{result:0{digits}d} {x_out:X} {sign:X} {carry:d} {zero:d} {negative:d}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="fail if the vector files differ from a fresh generation")
    args = parser.parse_args()
    decimal.getcontext().prec = 60
    failed = False
    for digits in WIDTHS:
        path = CASES_DIR / f"alu_vectors_d{digits}.txt"
        text = build(digits)
        if not args.check:
            path.write_text(text)
            print(f"wrote {path.name}: {text.count(chr(10)) - 3} vectors")
        elif not path.exists() or path.read_text() != text:
            print(f"FAIL alu vectors: {path.name} differs from the generator")
            failed = True
        else:
            print(f"PASS alu vectors DIGITS={digits}: {text.count(chr(10)) - 3} vectors")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
