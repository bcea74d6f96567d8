#!/usr/bin/env python3
import argparse
import random

import galois

SYM_W = 10
CW_SYMS = 544
LAST_POS = CW_SYMS - 1
PAR_SYMS = 30
T = 15
BEAT_SYMS = 16
CW_BEATS = 34
LAMBDA_TERMS = T + 1
OMEGA_TERMS = T
# The riBM evaluator carries an extra x^-30 against the textbook Omega, so
# Omega term i is evaluated at the power 30 + i of the inverse locator.
OMEGA_SHIFT = PAR_SYMS

GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
RS = galois.ReedSolomon(1023, 993, field=GF, alpha=GF(2), c=0)
ALPHA = GF(2)
ORDER = 1023


def apow(e):
    return ALPHA ** (e % ORDER)


def const_rows(c):
    # Row k masks the input bits whose product with c has bit k set.
    rows = [0] * SYM_W
    for i in range(SYM_W):
        v = int(c * GF(1 << i))
        for k in range(SYM_W):
            if (v >> k) & 1:
                rows[k] |= 1 << i
    return rows


def linear_rows(fn):
    rows = [0] * SYM_W
    for i in range(SYM_W):
        v = int(fn(GF(1 << i)))
        for k in range(SYM_W):
            if (v >> k) & 1:
                rows[k] |= 1 << i
    return rows


def sum_rows(consts):
    # Rows of sum_n consts[n] * x_n over the inputs x_n packed 10 bits apart.
    rows = [0] * SYM_W
    for n, c in enumerate(consts):
        for k, r in enumerate(const_rows(c)):
            rows[k] |= r << (SYM_W * n)
    return rows


def mul_rows():
    # Outer product bit 10j + i is a[i] & b[j].
    rows = [0] * SYM_W
    for j in range(SYM_W):
        for i in range(SYM_W):
            v = int(GF(1 << i) * GF(1 << j))
            for k in range(SYM_W):
                if (v >> k) & 1:
                    rows[k] |= 1 << (SYM_W * j + i)
    return rows


def syndrome_rows():
    # Inputs: beat symbol m at bits 10m, the old syndrome at bits 160.
    table = []
    for j in range(PAR_SYMS):
        consts = [apow(j * (BEAT_SYMS - 1 - m)) for m in range(BEAT_SYMS)]
        consts.append(apow(j * BEAT_SYMS))
        table.append(sum_rows(consts))
    return table


def eval_rows(terms, power, parity=None):
    table = []
    for m in range(BEAT_SYMS):
        consts = []
        for i in range(terms):
            use = parity is None or i % 2 == parity
            consts.append(apow(power(i) * m) if use else GF(0))
        table.append(sum_rows(consts))
    return table


def per_term(terms, exponent):
    return [const_rows(apow(exponent(i))) for i in range(terms)]


def build():
    t = {}
    t["GFL_GF_MUL_MASK"] = [mul_rows()]
    t["GFL_GF_SQUARE_MASK"] = [linear_rows(lambda x: x**2)]
    t["GFL_GF_POW4_MASK"] = [linear_rows(lambda x: x**4)]
    t["GFL_GF_POW16_MASK"] = [linear_rows(lambda x: x**16)]
    t["GFL_RS_SYNDROME_MASK"] = syndrome_rows()
    # The root count scans beats 33 down to 0, so its registers start at
    # beat 33 and end on the beat 0 value the correction scan starts from.
    last_beat = LAST_POS - BEAT_SYMS * (CW_BEATS - 1)
    t["GFL_RS_LAMBDA_LOAD_MASK"] = per_term(LAMBDA_TERMS, lambda i: -last_beat * i)
    t["GFL_RS_LAMBDA_BACK_MASK"] = per_term(LAMBDA_TERMS, lambda i: -BEAT_SYMS * i)
    t["GFL_RS_LAMBDA_STEP_MASK"] = per_term(LAMBDA_TERMS, lambda i: BEAT_SYMS * i)
    t["GFL_RS_LAMBDA_EVEN_MASK"] = eval_rows(LAMBDA_TERMS, lambda i: i, 0)
    t["GFL_RS_LAMBDA_ODD_MASK"] = eval_rows(LAMBDA_TERMS, lambda i: i, 1)
    t["GFL_RS_OMEGA_LOAD_MASK"] = per_term(
        OMEGA_TERMS, lambda i: -(OMEGA_SHIFT + i) * LAST_POS
    )
    t["GFL_RS_OMEGA_STEP_MASK"] = per_term(OMEGA_TERMS, lambda i: BEAT_SYMS * (OMEGA_SHIFT + i))
    t["GFL_RS_OMEGA_EVAL_MASK"] = eval_rows(OMEGA_TERMS, lambda i: OMEGA_SHIFT + i)
    return t


# BIT MODEL OF THE DECODER DATA PATH


def apply(rows, vector):
    out = 0
    for k, r in enumerate(rows):
        out |= (bin(r & vector).count("1") & 1) << k
    return out


def pack(values):
    v = 0
    for n, x in enumerate(values):
        v |= int(x) << (SYM_W * n)
    return v


def unpack(v, count):
    return [(v >> (SYM_W * n)) & 0x3FF for n in range(count)]


def gf_mul(t, a, b):
    outer = 0
    for j in range(SYM_W):
        if (b >> j) & 1:
            outer |= a << (SYM_W * j)
    return apply(t["GFL_GF_MUL_MASK"][0], outer)


def gf_inv(t, x):
    a1 = gf_mul(t, apply(t["GFL_GF_SQUARE_MASK"][0], x), x)
    a2 = gf_mul(t, apply(t["GFL_GF_POW4_MASK"][0], a1), a1)
    a3 = gf_mul(t, apply(t["GFL_GF_POW16_MASK"][0], a2), a2)
    a4 = gf_mul(t, apply(t["GFL_GF_SQUARE_MASK"][0], a3), x)
    return apply(t["GFL_GF_SQUARE_MASK"][0], a4)


def ribm(t, syn):
    size = 3 * T + 1
    delta = list(syn) + [0] * (size - PAR_SYMS)
    delta[3 * T] = 1
    theta = list(delta)
    gamma, k = 1, 0
    for _ in range(PAR_SYMS):
        d0 = delta[0]
        ext = delta + [0]
        new = [gf_mul(t, gamma, ext[i + 1]) ^ gf_mul(t, d0, theta[i]) for i in range(size)]
        if d0 != 0 and k >= 0:
            theta, gamma, k = ext[1:], d0, -k - 1
        else:
            k += 1
        delta = new
    return delta, k


def model_decode(t, received):
    beats = [pack(received[BEAT_SYMS * b : BEAT_SYMS * (b + 1)]) for b in range(CW_BEATS)]
    syn = [0] * PAR_SYMS
    for b in beats:
        syn = [apply(t["GFL_RS_SYNDROME_MASK"][j], b | (syn[j] << 160)) for j in range(PAR_SYMS)]
    if not any(syn):
        return list(received), 0
    delta, k = ribm(t, syn)
    length = (PAR_SYMS - k) // 2
    lam = [apply(t["GFL_RS_LAMBDA_LOAD_MASK"][i], delta[T + i]) for i in range(LAMBDA_TERMS)]
    omega = [apply(t["GFL_RS_OMEGA_LOAD_MASK"][i], delta[i]) for i in range(OMEGA_TERMS)]

    # Root count, beats 33 down to 0
    roots = 0
    for _ in range(CW_BEATS):
        vec = pack(lam)
        for m in range(BEAT_SYMS):
            even = apply(t["GFL_RS_LAMBDA_EVEN_MASK"][m], vec)
            odd = apply(t["GFL_RS_LAMBDA_ODD_MASK"][m], vec)
            roots += even == odd
        lam_next = [apply(t["GFL_RS_LAMBDA_BACK_MASK"][i], lam[i]) for i in range(LAMBDA_TERMS)]
        last = lam
        lam = lam_next
    if k < 0 or roots != length:
        return list(received), -1

    # Correction scan, beats 0 to 33
    lam = last
    out = list(received)
    for b in range(CW_BEATS):
        lvec, ovec = pack(lam), pack(omega)
        for m in range(BEAT_SYMS):
            even = apply(t["GFL_RS_LAMBDA_EVEN_MASK"][m], lvec)
            odd = apply(t["GFL_RS_LAMBDA_ODD_MASK"][m], lvec)
            if even == odd:
                w = apply(t["GFL_RS_OMEGA_EVAL_MASK"][m], ovec)
                out[BEAT_SYMS * b + m] ^= gf_mul(t, w, gf_inv(t, odd))
        lam = [apply(t["GFL_RS_LAMBDA_STEP_MASK"][i], lam[i]) for i in range(LAMBDA_TERMS)]
        omega = [apply(t["GFL_RS_OMEGA_STEP_MASK"][i], omega[i]) for i in range(OMEGA_TERMS)]
    return out, length


def self_check(t, count):
    rng = random.Random(7)
    for x in range(1, 1024):
        if int(GF(x) * GF(gf_inv(t, x))) != 1:
            raise SystemExit("inverse chain is wrong")
    for n in range(count):
        msg = GF([rng.randrange(1024) for _ in range(CW_SYMS - PAR_SYMS)])
        cw = RS.encode(msg)
        errors = [0, 1, 5, 15, 16, 30][n % 6]
        for p in rng.sample(range(CW_SYMS), errors):
            cw[p] ^= GF(rng.randrange(1, 1024))
        ref, ref_count = RS.decode(cw, output="codeword", errors=True)
        out, out_count = model_decode(t, [int(s) for s in cw])
        if out_count != int(ref_count) or out != [int(s) for s in ref]:
            raise SystemExit(f"table model differs from galois with {errors} errors")


# OUTPUT


def emit(f, name, table):
    row_w = {
        "GFL_RS_SYNDROME_MASK": (BEAT_SYMS + 1) * SYM_W,
        "GFL_RS_LAMBDA_EVEN_MASK": LAMBDA_TERMS * SYM_W,
        "GFL_RS_LAMBDA_ODD_MASK": LAMBDA_TERMS * SYM_W,
        "GFL_RS_OMEGA_EVAL_MASK": OMEGA_TERMS * SYM_W,
        "GFL_GF_MUL_MASK": SYM_W * SYM_W,
    }.get(name, SYM_W)
    digits = (row_w + 3) // 4
    total = len(table) * SYM_W
    f.write(f"localparam [{total}*{row_w}-1:0] {name} = {{\n")
    lines = []
    for n in reversed(range(len(table))):
        for k in reversed(range(SYM_W)):
            lines.append(f"    {row_w}'h{table[n][k]:0{digits}x}")
    f.write(",\n".join(lines))
    f.write("\n};\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", default="rtl/include/gfl_gf_tables.vh")
    ap.add_argument("--checks", type=int, default=12)
    args = ap.parse_args()

    t = build()
    self_check(t, args.checks)

    with open(args.out, "w") as f:
        f.write("// Generated by scripts/gen_gf_tables.py, do not edit\n")
        f.write("// GF(2^10) with p(x) = x^10 + x^3 + 1 and alpha = x. Row k of a table entry\n")
        f.write("// masks the input bits that XOR into output bit k, and entry n starts at\n")
        f.write("// row 10n.\n")
        sections = [
            ("GENERAL MULTIPLY AND POWERS", ["GFL_GF_MUL_MASK", "GFL_GF_SQUARE_MASK",
                                             "GFL_GF_POW4_MASK", "GFL_GF_POW16_MASK"]),
            ("SYNDROMES, ONE ENTRY PER SYNDROME", ["GFL_RS_SYNDROME_MASK"]),
            ("ERROR LOCATOR SCAN, ONE ENTRY PER TERM",
             ["GFL_RS_LAMBDA_LOAD_MASK", "GFL_RS_LAMBDA_BACK_MASK", "GFL_RS_LAMBDA_STEP_MASK"]),
            ("ERROR LOCATOR VALUES, ONE ENTRY PER BEAT SYMBOL",
             ["GFL_RS_LAMBDA_EVEN_MASK", "GFL_RS_LAMBDA_ODD_MASK"]),
            ("ERROR EVALUATOR SCAN, ONE ENTRY PER TERM",
             ["GFL_RS_OMEGA_LOAD_MASK", "GFL_RS_OMEGA_STEP_MASK"]),
            ("ERROR EVALUATOR VALUES, ONE ENTRY PER BEAT SYMBOL", ["GFL_RS_OMEGA_EVAL_MASK"]),
        ]
        for title, names in sections:
            f.write(f"\n// {title}\n")
            for name in names:
                emit(f, name, t[name])


if __name__ == "__main__":
    main()
