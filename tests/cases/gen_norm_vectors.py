#!/usr/bin/env python3
"""Writes the pundit_norm vector files norm_<set>.txt next to this script.

Every expected result is computed with the decimal module (Context.plus and quantize in the
five rounding modes), then mapped to the block's flagged results; the chapter's worked
examples are typed in and must agree. --check fails if a committed file differs."""
import argparse
import decimal
import pathlib
import random
import sys
from decimal import Context, Decimal

CASES_DIR = pathlib.Path(__file__).resolve().parent
# Parameter sets: name -> (IN_DIGITS, OUT_DIGITS, EXP_W, EMIN, EMAX), each with a named seed.
PARAM_SETS = {
    "d24": (24, 12, 10, -99, 99),
    "d32_16": (32, 16, 10, -99, 99),
    "d4_3": (4, 3, 10, -99, 99),
    "d4_3_e6": (4, 3, 6, -30, 31),
    "d4_16": (4, 16, 10, -99, 99),
}
SEEDS = {"d24": 24_1218, "d32_16": 32_1618, "d4_3": 4_0318, "d4_3_e6": 4_0306, "d4_16": 4_1618}
SCI, ENG, FIX, FMT_RESERVED = 0, 1, 2, 3
MODES = (decimal.ROUND_HALF_UP, decimal.ROUND_HALF_EVEN, decimal.ROUND_DOWN,
         decimal.ROUND_CEILING, decimal.ROUND_FLOOR)
MODE_NAMES = {"HALF_UP": 0, "HALF_EVEN": 1, "DOWN": 2, "CEILING": 3, "FLOOR": 4}
INEXACT, OVERFLOW, UNDERFLOW, INVALID, ZERO, FALLBACK = (1 << bit for bit in range(6))
FLAG_NAMES = {"inexact": INEXACT, "overflow": OVERFLOW, "underflow": UNDERFLOW,
              "invalid": INVALID, "zero": ZERO, "fallback": FALLBACK}
PREC_CODES = 32
RANDOM_CASES = 60
UNBOUNDED = 10**9

# The chapter's worked examples at the defaults: sign, C, E, format, precision, mode, then
# the result's sign, K, P, X and flags as the chapter's tables print them.
EXAMPLES = [
    (0, "123456", 0, SCI, 3, "HALF_UP", 0, "123000000000", 1, 5, "inexact"),
    (0, "9995", -3, SCI, 3, "HALF_UP", 0, "100000000000", 1, 1, "inexact"),
    (0, "5", 0, SCI, 3, "HALF_UP", 0, "500000000000", 1, 0, ""),
    (0, "5", 0, SCI, 0, "HALF_UP", 0, "500000000000", 1, 0, ""),
    (0, "7", 0, SCI, 20, "HALF_UP", 0, "700000000000", 1, 0, ""),
    (0, "12345", 0, ENG, 4, "HALF_UP", 0, "123500000000", 2, 3, "inexact"),
    (0, "123", -6, ENG, 3, "HALF_UP", 0, "123000000000", 3, -6, ""),
    (0, "99996", -2, ENG, 4, "HALF_UP", 0, "100000000000", 1, 3, "inexact"),
    (0, "12345", 0, ENG, 1, "HALF_UP", 0, "100000000000", 2, 3, "inexact"),
    (1, "47", -3, ENG, 2, "HALF_EVEN", 1, "470000000000", 2, -3, ""),
    (0, "5", -1, ENG, 1, "HALF_UP", 0, "500000000000", 3, -3, ""),
    (0, "314159", -5, FIX, 2, "HALF_UP", 0, "314000000000", 1, 0, "inexact"),
    (0, "5", -2, FIX, 2, "HALF_UP", 0, "500000000000", -1, 0, ""),
    (0, "99996", -3, FIX, 2, "HALF_UP", 0, "100000000000", 3, 0, "inexact"),
    (0, "4", -3, FIX, 2, "HALF_UP", 0, "000000000000", 1, 0, "zero inexact"),
    (0, "4", -3, FIX, 2, "CEILING", 0, "100000000000", -1, 0, "inexact"),
    (1, "4", -3, FIX, 2, "FLOOR", 1, "100000000000", -1, 0, "inexact"),
    (0, "15", -3, FIX, 2, "HALF_EVEN", 0, "200000000000", -1, 0, "inexact"),
    (0, "1", -9, FIX, 2, "CEILING", 0, "100000000000", -1, 0, "inexact"),
    (0, "1234", 5, FIX, 0, "HALF_UP", 0, "123400000000", 9, 0, ""),
    (0, "1234567890125", -1, FIX, 0, "HALF_EVEN", 0, "123456789012", 12, 0, "inexact"),
    (0, "9999999999996", -3, FIX, 2, "DOWN", 0, "999999999999", 10, 0, "inexact"),
    (0, "12345678901", 0, FIX, 2, "HALF_UP", 0, "123456789010", 1, 10, "fallback"),
    (0, "9999999999996", -3, FIX, 2, "HALF_UP", 0, "100000000000", 1, 10, "fallback inexact"),
    (0, "123", 0, FIX, 15, "HALF_UP", 0, "123000000000", 1, 2, "fallback"),
    (0, "25", -1, SCI, 1, "HALF_UP", 0, "300000000000", 1, 0, "inexact"),
    (0, "25", -1, SCI, 1, "HALF_EVEN", 0, "200000000000", 1, 0, "inexact"),
    (0, "25", -1, SCI, 1, "DOWN", 0, "200000000000", 1, 0, "inexact"),
    (0, "25", -1, SCI, 1, "CEILING", 0, "300000000000", 1, 0, "inexact"),
    (0, "25", -1, SCI, 1, "FLOOR", 0, "200000000000", 1, 0, "inexact"),
    (1, "25", -1, SCI, 1, "HALF_UP", 1, "300000000000", 1, 0, "inexact"),
    (1, "25", -1, SCI, 1, "HALF_EVEN", 1, "200000000000", 1, 0, "inexact"),
    (1, "25", -1, SCI, 1, "DOWN", 1, "200000000000", 1, 0, "inexact"),
    (1, "25", -1, SCI, 1, "CEILING", 1, "200000000000", 1, 0, "inexact"),
    (1, "25", -1, SCI, 1, "FLOOR", 1, "300000000000", 1, 0, "inexact"),
    (0, "35", -1, SCI, 1, "HALF_UP", 0, "400000000000", 1, 0, "inexact"),
    (0, "35", -1, SCI, 1, "HALF_EVEN", 0, "400000000000", 1, 0, "inexact"),
    (0, "35", -1, SCI, 1, "DOWN", 0, "300000000000", 1, 0, "inexact"),
    (0, "35", -1, SCI, 1, "CEILING", 0, "400000000000", 1, 0, "inexact"),
    (0, "35", -1, SCI, 1, "FLOOR", 0, "300000000000", 1, 0, "inexact"),
    (0, "251", -2, SCI, 1, "HALF_UP", 0, "300000000000", 1, 0, "inexact"),
    (0, "251", -2, SCI, 1, "HALF_EVEN", 0, "300000000000", 1, 0, "inexact"),
    (0, "251", -2, SCI, 1, "DOWN", 0, "200000000000", 1, 0, "inexact"),
    (0, "251", -2, SCI, 1, "CEILING", 0, "300000000000", 1, 0, "inexact"),
    (0, "251", -2, SCI, 1, "FLOOR", 0, "200000000000", 1, 0, "inexact"),
    (0, "99996", 95, SCI, 4, "HALF_UP", 0, "999999999999", 1, 99, "overflow inexact"),
    (1, "5", 100, ENG, 3, "HALF_UP", 1, "999999999999", 1, 99, "overflow inexact"),
    (0, "1234", -103, SCI, 3, "HALF_UP", 0, "000000000000", 1, 0, "underflow inexact zero"),
    (0, "99999", -104, SCI, 3, "HALF_UP", 0, "100000000000", 1, -99, "inexact"),
    (1, "99999", -104, SCI, 3, "DOWN", 0, "000000000000", 1, 0, "underflow inexact zero"),
    (1, "0", 50, SCI, 3, "HALF_UP", 0, "000000000000", 1, 0, "zero"),
    (0, "1A", 0, SCI, 3, "HALF_UP", 0, "000000000000", 1, 0, "invalid"),
]


def reference(params, case):
    """(sign, K digits, X, P, flags) for one operand, from decimal, per the chapter."""
    in_digits, out_digits, exp_w, emin, emax = params
    sign, coef, exp, fmt, prec, rnd = case
    zero_result = (0, "0" * out_digits, 0, 1)
    if any(nibble not in "0123456789" for nibble in coef):
        return zero_result + (INVALID,)
    if int(coef) == 0:
        return zero_result + (ZERO,)
    fmt = SCI if fmt == FMT_RESERVED else fmt
    rounding = MODES[rnd] if rnd < len(MODES) else decimal.ROUND_HALF_UP
    value = Decimal((sign, tuple(int(digit) for digit in coef.lstrip("0")), exp))
    fallback = False

    def to_digits(rounded):
        return Context(prec=out_digits, rounding=rounding, Emin=-UNBOUNDED,
                       Emax=UNBOUNDED).plus(rounded)

    if fmt == FIX:
        decimals = min(prec, out_digits - 1)
        wide = Context(prec=in_digits + 2**(exp_w - 1) + 16, Emin=-UNBOUNDED, Emax=UNBOUNDED)
        rounded = value.quantize(Decimal(1).scaleb(-decimals), rounding=rounding, context=wide)
        if rounded == 0:
            return zero_result + (ZERO | INEXACT,)
        adjusted = rounded.adjusted()
        point, shown = adjusted + 1, 0
        if adjusted + 1 > out_digits - decimals:
            fallback = True
            rounded = to_digits(value)
            adjusted = rounded.adjusted()
            point, shown = 1, adjusted
    else:
        digits = min(max(prec, 1), out_digits)
        rounded = Context(prec=digits, rounding=rounding, Emin=-UNBOUNDED,
                          Emax=UNBOUNDED).plus(value)
        adjusted = rounded.adjusted()
        point, shown = (1, adjusted) if fmt == SCI else (adjusted % 3 + 1,
                                                         adjusted - adjusted % 3)
    inexact = INEXACT if rounded != value else 0
    if adjusted > emax:
        return (sign, "9" * out_digits, emax, 1,
                OVERFLOW | INEXACT | (FALLBACK if fallback else 0))
    if adjusted < emin:
        return zero_result + (UNDERFLOW | INEXACT | ZERO,)
    kept = "".join(str(digit) for digit in rounded.as_tuple().digits).rstrip("0")
    if len(kept) > out_digits:
        sys.exit(f"reference kept {len(kept)} digits for {case}")
    return (sign, kept.ljust(out_digits, "0"), shown, point,
            inexact | (FALLBACK if fallback else 0))


def coef_field(in_digits, significant):
    """The IN_DIGITS-digit field holding a digit string, or None if it does not fit."""
    return significant.rjust(in_digits, "0") if len(significant) <= in_digits else None


def exp_range(exp_w):
    return -(2**(exp_w - 1)), 2**(exp_w - 1) - 1


def rich_digits(rng, count):
    pool = rng.choice(("059", "09", "5", "9", "0123456789", "45"))
    return "".join(rng.choice(pool) for _ in range(count))


def build_cases(name, params):
    """Operands of one parameter set: directed groups from the chapter's test list, then
    random ones with digit pools rich in 0, 5 and 9."""
    in_digits, out_digits, exp_w, emin, emax = params
    rng = random.Random(SEEDS[name])
    exp_low, exp_high = exp_range(exp_w)
    cases = []

    def add(sign, significant, exp, fmt, prec, rnd):
        field = coef_field(in_digits, significant)
        if field is not None and exp_low <= exp <= exp_high:
            cases.append((sign, field, exp, fmt, prec, rnd))

    def mode_sign(index):
        return index % 5, (index // 5) % 2

    # Ties at every precision: 5 then zeros, after an odd and an even last digit, and 5
    # then a non-zero digit at every distance the field allows (inside the window, at the
    # window's end and beyond it), in every mode and both signs.
    for prec in range(1, out_digits + 1):
        for rnd in range(5):
            sign = (prec + rnd) % 2
            lead = rich_digits(rng, prec - 1)
            add(sign, lead + "35", rng.randrange(-prec, 2), SCI, prec, rnd)
            add(1 - sign, lead + "45" + "0" * rng.randrange(3), -prec, SCI, prec, rnd)
        for distance in range(1, in_digits - prec):
            rnd, sign = mode_sign(distance + prec)
            add(sign, "1" * (prec - 1) + "2" + "5" + "0" * (distance - 1) + "1", 0, SCI, prec,
                rnd)
    for decimals in range(out_digits):
        for rnd in range(5):
            add(rnd % 2, "7" + "3" * decimals + "5", -decimals - 1, FIX, decimals, rnd)
            add(1 - rnd % 2, "2" + "4" * decimals + "5" + "0", -decimals - 2, FIX, decimals,
                rnd)
            add(rnd % 2, "5" + "0" * rng.randrange(3) + "1", -decimals - 4, FIX, decimals,
                rnd)
    # Runs of nines rounding up through every kept digit into renormalisation, in each
    # format; FIX from k = OUT_DIGITS - 1 (fits) and k = OUT_DIGITS (falls back).
    for prec in range(1, out_digits + 1):
        for fmt in (SCI, ENG):
            add(0, "9" * prec + "5", rng.randrange(-prec - 3, 3), fmt, prec, 0)
            add(1, "9" * prec + "01", rng.randrange(-prec - 3, 3), fmt, prec, 4)
            add(0, "9" * (prec + 1), rng.randrange(-prec - 3, 3), fmt, prec, 1)
            add(1, "9" * prec + "4", rng.randrange(-prec - 3, 3), fmt, prec, 0)
    for decimals in range(out_digits):
        for kept in (out_digits - 1, out_digits, out_digits + 1):
            if kept > decimals:
                add(0, "9" * kept + "6", -decimals - 1, FIX, decimals, 0)
                add(0, "9" * kept + "6", -decimals - 1, FIX, decimals, 2)
    # FIX at k = -1 and 0 (no kept digit), and fallback before and after rounding.
    for decimals in range(out_digits):
        for rnd in range(5):
            add(rnd % 2, "6" if rnd % 2 else "5", -decimals - 1, FIX, decimals, rnd)
            add(1 - rnd % 2, "3" + rich_digits(rng, 2), -decimals - 4, FIX, decimals, rnd)
        add(0, "1" * (out_digits - decimals + 1), 0, FIX, decimals, 0)
        add(1, "1" * (out_digits - decimals), 0, FIX, decimals, 0)
    # Exponent range: EMAX and one past, EMIN and one below, each reached directly and by
    # rounding; the extreme input exponents; zero with any exponent.
    for fmt in (SCI, ENG, FIX, FMT_RESERVED):
        for sign in (0, 1):
            for target in (emax, emax + 1, emin, emin - 1):
                add(sign, "12", target - 1, fmt, 3, 0)
                add(sign, "9" * 4, target - 4, fmt, 3, 0)
                add(sign, "9" * 4, target - 4, fmt, 3, 2)
            for exp in (exp_low, exp_low + 1, exp_high - 1, exp_high):
                add(sign, "7", exp, fmt, out_digits, 1)
                add(sign, rich_digits(rng, in_digits), exp, fmt, 4, 3 + sign)
                add(sign, "0" * in_digits, exp, fmt, rng.randrange(PREC_CODES), rng.randrange(8))
            add(sign, "0", rng.randint(exp_low, exp_high), fmt, 5, 0)
    # Every precision code in every format code, with every mode code.
    for fmt in range(4):
        for prec in range(PREC_CODES):
            significant = rich_digits(rng, rng.randint(1, in_digits))
            add(rng.randrange(2), significant, rng.randint(-in_digits - 4, 4), fmt, prec,
                rng.randrange(8))
    # A nibble of 10 .. 15 in each digit position, in a zero and in a random coefficient.
    for position in range(in_digits):
        for background in ("0" * in_digits, rich_digits(rng, in_digits)):
            digits = list(background)
            digits[in_digits - 1 - position] = "ABCDEF"[(position + len(cases)) % 6]
            add(rng.randrange(2), "".join(digits), rng.randint(-5, 5), rng.randrange(4),
                rng.randrange(PREC_CODES), rng.randrange(8))
    for _ in range(RANDOM_CASES):
        significant = rich_digits(rng, rng.randint(1, in_digits))
        add(rng.randrange(2), significant, rng.randint(exp_low, exp_high), rng.randrange(4),
            rng.randrange(PREC_CODES), rng.randrange(8))
    return cases


def check_examples():
    params = PARAM_SETS["d24"]
    for (sign, coef, exp, fmt, prec, mode, out_sign, digits, point, shown,
         flag_names) in EXAMPLES:
        case = (sign, coef.rjust(params[0], "0"), exp, fmt, prec, MODE_NAMES[mode])
        flags = sum(FLAG_NAMES[flag] for flag in flag_names.split())
        expected = (out_sign, digits, shown, point, flags)
        got = reference(params, case)
        if got != expected:
            sys.exit(f"decimal disagrees with the chapter: {case}: {got} != {expected}")


def render(name, params):
    in_digits, out_digits, exp_w, emin, emax = params
    cases = build_cases(name, params)
    if name == "d24":
        cases = [(sign, coef.rjust(in_digits, "0"), exp, fmt, prec, MODE_NAMES[mode])
                 for (sign, coef, exp, fmt, prec, mode, *_) in EXAMPLES] + cases
    lines = [f"# Generated by tests/cases/gen_norm_vectors.py (seed {SEEDS[name]}); do not edit.",
             f"# params IN_DIGITS={in_digits} OUT_DIGITS={out_digits} EXP_W={exp_w} "
             f"EMIN={emin} EMAX={emax}",
             "# in: sign coef exp fmt prec rnd ; out: sign coef exp point flags",
             "# coef: BCD nibbles in hex, most significant first; exp, point: decimal; "
             "flags: hex, bit 0 inexact .. bit 5 fallback"]
    for case in cases:
        sign, coef, exp, fmt, prec, rnd = case
        out_sign, digits, shown, point, flags = reference(params, case)
        lines.append(f"{sign} {coef} {exp} {fmt} {prec} {rnd} ; "
                     f"{out_sign} {digits} {shown} {point} {flags:02X}")
    return "\n".join(lines) + "\n", len(cases)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="fail if a vector file differs from a fresh generation")
    args = parser.parse_args()
    check_examples()
    print(f"PASS norm.vectors_examples: {len(EXAMPLES)} chapter examples agree with decimal")
    failed = False
    for name, params in PARAM_SETS.items():
        path = CASES_DIR / f"norm_{name}.txt"
        text, count = render(name, params)
        if not args.check:
            path.write_text(text)
            print(f"wrote {path.name}: {count} vectors")
        elif not path.exists() or path.read_text() != text:
            print(f"FAIL norm.vectors_{name}: {path.name} differs from the generator")
            failed = True
        else:
            print(f"PASS norm.vectors_{name}: {path.name} matches, {count} vectors")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
