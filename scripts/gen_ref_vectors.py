#!/usr/bin/env python3
import argparse
import random
import zlib

import galois

CW_SYMS = 544
MSG_SYMS = 514
PAR_SYMS = 30
T = 15
SYM_W = 10
SYM_MASK = (1 << SYM_W) - 1
CW_BITS = CW_SYMS * SYM_W
MSG_BITS = MSG_SYMS * SYM_W
CRC_DATA_BYTES = 124

GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
RS = galois.ReedSolomon(1023, 993, field=GF, alpha=GF(2), c=0)


def symbols_to_int(symbols):
    value = 0
    for index, symbol in enumerate(symbols):
        value |= int(symbol) << (SYM_W * index)
    return value


def encode(message):
    return [int(s) for s in RS.encode(GF(message))]


def decode(received):
    corrected, count = RS.decode(GF(received), output="codeword", errors=True)
    return [int(s) for s in corrected], int(count)


def hex_digits(value, bits):
    return format(value, "0%dx" % ((bits + 3) // 4))


# ERROR PATTERNS

def random_errors(rng, count, positions=None):
    pool = list(range(CW_SYMS)) if positions is None else list(positions)
    return {s: rng.randrange(1, SYM_MASK + 1) for s in rng.sample(pool, count)}


def bit_burst(rng, start, length):
    """Flips a run of bits whose first and last bits are always flipped."""
    flips = {start, start + length - 1}
    flips |= {b for b in range(start + 1, start + length - 1) if rng.random() < 0.5}
    errors = {}
    for bit in flips:
        symbol = bit // SYM_W
        errors[symbol] = errors.get(symbol, 0) ^ (1 << (bit % SYM_W))
    return {s: v for s, v in errors.items() if v}


def near_other(rng, message, codeword):
    """Places the word within 12 symbols of another codeword, so galois miscorrects."""
    other_message = list(message)
    for symbol in rng.sample(range(MSG_SYMS), 3):
        other_message[symbol] ^= rng.randrange(1, SYM_MASK + 1)
    other = encode(other_message)
    errors = {s: a ^ b for s, (a, b) in enumerate(zip(codeword, other)) if a != b}
    for symbol, value in random_errors(rng, 12).items():
        errors[symbol] = errors.get(symbol, 0) ^ value
    return {s: v for s, v in errors.items() if v}


def error_cases(rng, message_index):
    """Returns (name, errors) pairs for one codeword."""
    cases = []

    # correctable counts, spread over every codeword
    for count in range(T + 1):
        if (count + message_index) % 3 == 0 or count in (0, 1, T):
            cases.append(("rand%d" % count, random_errors(rng, count)))

    # past the correction limit
    for count in (16, 17, 20, 30, 60):
        if (count + message_index) % 4 == 0:
            cases.append(("rand%d" % count, random_errors(rng, count)))
    return cases


def fixed_cases(rng):
    """Edge positions and bursts, applied to the random codewords in turn."""
    parity = range(MSG_SYMS, CW_SYMS)
    cases = [
        ("first_last", {0: rng.randrange(1, SYM_MASK + 1), CW_SYMS - 1: rng.randrange(1, SYM_MASK + 1)}),
        ("parity15", random_errors(rng, T, parity)),
        ("parity16", random_errors(rng, 16, parity)),
        ("lane_field", {512: 0x3FF, 513: 0x001}),
        ("all_bits15", {s: SYM_MASK for s in rng.sample(range(CW_SYMS), T)}),
        ("span15", {s: rng.randrange(1, SYM_MASK + 1) for s in range(200, 200 + T)}),
        ("span16", {s: rng.randrange(1, SYM_MASK + 1) for s in range(300, 316)}),
    ]
    for length in (1, 11, 50, 100, 131, 140, 141, 150, 160):
        start = rng.randrange(0, CW_BITS - length)
        cases.append(("burst%d" % length, bit_burst(rng, start, length)))
    for beat in (0, 31, 33):
        cases.append(("beat%d_wiped" % beat, {s: SYM_MASK for s in range(beat * 16, beat * 16 + 16)}))
    cases.append(("beat32_msb", {s: 0x200 for s in range(32 * 16, 32 * 16 + 16)}))
    return cases


# OUTPUT
# Tokens are separated by white space. Vectors are hexadecimal, most significant
# digit first, and bit i of a vector is codeword or flit bit i.
#   E <message, 5140 bits> <codeword, 5440 bits>
#   D <name> <galois error count> <symbol errors> {<symbol> <hex value>} <result>
#   C <header and payload, 992 bits> <crc32>
# A D vector corrupts the codeword of the E vector above it. Its result is "="
# when galois returns that codeword, "-" when galois finds the word
# uncorrectable, and otherwise the codeword galois returned.

def write_decode(out, name, codeword, errors):
    received = list(codeword)
    for symbol, value in errors.items():
        received[symbol] ^= value
    corrected, count = decode(received)
    if count < 0:
        result = "-"
    elif corrected == codeword:
        result = "="
    else:
        result = hex_digits(symbols_to_int(corrected), CW_BITS)
    pairs = " ".join("%d %03x" % (s, v) for s, v in sorted(errors.items()))
    out.write("D %s %d %d %s %s\n" % (name, count, len(errors), pairs, result))


def write_crc(out, data):
    value = int.from_bytes(data, "little")
    out.write("C %s %08x\n" % (hex_digits(value, CRC_DATA_BYTES * 8), zlib.crc32(data)))


def main():
    parser = argparse.ArgumentParser(description="Writes galois RS(544,514) and zlib CRC-32 vectors")
    parser.add_argument("--seed", type=int, default=544514)
    parser.add_argument("--messages", type=int, default=30)
    parser.add_argument("--out", default="dv/tests/cases/ref/gfl_ref_vectors.txt")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    messages = [[0] * MSG_SYMS, [SYM_MASK] * MSG_SYMS]
    messages += [[rng.randrange(SYM_MASK + 1) for _ in range(MSG_SYMS)] for _ in range(args.messages)]
    fixed = fixed_cases(rng)

    with open(args.out, "w") as out:
        out.write("# Generated by scripts/gen_ref_vectors.py --seed %d --messages %d\n" % (args.seed, args.messages))

        # RS CODEWORDS AND DECODES
        for index, message in enumerate(messages):
            codeword = encode(message)
            assert codeword[:MSG_SYMS] == message
            out.write("E %s %s\n" % (hex_digits(symbols_to_int(message), MSG_BITS),
                                     hex_digits(symbols_to_int(codeword), CW_BITS)))
            cases = error_cases(rng, index)
            if index >= 2 and index - 2 < len(fixed):
                cases.append(fixed[index - 2])
            if index % 8 == 5:
                cases.append(("near_other", near_other(rng, message, codeword)))
            for name, errors in cases:
                write_decode(out, name, codeword, errors)

        # CRC-32
        write_crc(out, bytes(CRC_DATA_BYTES))
        write_crc(out, bytes([0xFF] * CRC_DATA_BYTES))
        for bit in (0, 7, 8, 991):
            data = bytearray(CRC_DATA_BYTES)
            data[bit // 8] = 1 << (bit % 8)
            write_crc(out, bytes(data))
        for _ in range(24):
            write_crc(out, bytes(rng.randrange(256) for _ in range(CRC_DATA_BYTES)))


if __name__ == "__main__":
    main()
