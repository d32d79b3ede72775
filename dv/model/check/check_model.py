#!/usr/bin/env python3
import argparse
import hashlib
import random
import sys

import galois
import numpy as np

from model_lib import FULL, REDUCED, ST, Model, encode, load_library

PRIMES_31 = [2013265921, 1811939329, 2113929217]


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print("MISMATCH %s" % what)

    def equal(self, got, want, what):
        got = np.asarray(got, dtype=object)
        want = np.asarray(want, dtype=object)
        same = got.shape == want.shape and bool(np.all(got == want))
        if not same:
            where = np.nonzero(got != want)[0] if got.shape == want.shape else []
            detail = ""
            if len(where):
                i = where[0]
                detail = " first at %d: got %s want %s" % (i, got[i], want[i])
            what = what + detail
        self.expect(same, what)


def valuation(v):
    return (v & -v).bit_length() - 1


def table_root(q, model):
    """root of exact order 2^w, as the modulus table holds it"""
    w = min(valuation(q - 1), 2 * model.log_lanes + 1)
    g = int(galois.GF(q).primitive_element)
    root = pow(g, (q - 1) >> w, q)
    return root, pow(root, -1, q)


def load_mod(check, model, index, q):
    root, root_inv = table_root(q, model)
    check.equal(model.load_modulus(index, q, root, root_inv), [ST["OK"]], "MODLOAD %d" % q)


def negacyclic_reference(a, q, logn):
    """forward negacyclic transform through galois's cyclic NTT and the twist"""
    n = 1 << logn
    psi = pow(int(galois.GF(q).primitive_element), (q - 1) // (2 * n), q)
    twist = np.array([pow(psi, i, q) for i in range(n)], dtype=object)
    twisted = np.array([int(x) for x in (np.asarray(a, dtype=object) * twist) % q], dtype=np.int64)
    return np.array(galois.ntt(twisted, size=n, modulus=q), dtype=np.int64), twist


def negacyclic_inverse_reference(values, q, logn, twist):
    n = 1 << logn
    plain = np.array(galois.intt(np.asarray(values, dtype=np.int64), size=n, modulus=q),
                     dtype=object)
    untwist = np.array([pow(int(t), -1, q) for t in twist], dtype=object)
    return np.array([int(x) for x in (plain * untwist) % q], dtype=np.int64)


def check_transforms(check, lib, rng):
    cases = [
        (FULL, 786433, [13, 14, 15, 16]),
        (FULL, 1179649, [13, 16]),
        (FULL, 65537, [13, 15]),
        (FULL, 2013265921, [14, 16]),
        (REDUCED, 65537, [5, 6, 7, 8]),
        (REDUCED, 1811939329, [5, 8]),
    ]
    for build, q, sizes in cases:
        model = Model(lib, build)
        load_mod(check, model, 3, q)
        for logn in sizes:
            n = 1 << logn
            a = np.array([rng.randrange(q) for _ in range(n)], dtype=np.int64)
            a[0] = q - 1
            want, twist = negacyclic_reference(a, q, logn)
            model.put_limb(0, a, logn)
            span = model.buffers(logn)
            check.equal(model.run("NTT", logn=logn, mod=3, src0=0, dst0=span), [ST["OK"]],
                        "NTT status q=%d logn=%d" % (q, logn))
            check.equal(model.get_limb(span, logn), want, "NTT q=%d logn=%d" % (q, logn))

            evaluation = np.array([rng.randrange(q) for _ in range(n)], dtype=np.int64)
            model.put_limb(span, evaluation, logn)
            check.equal(model.run("INTT", logn=logn, mod=3, src0=span, dst0=span), [ST["OK"]],
                        "INTT status q=%d logn=%d" % (q, logn))
            check.equal(model.get_limb(span, logn),
                        negacyclic_inverse_reference(evaluation, q, logn, twist),
                        "INTT q=%d logn=%d" % (q, logn))
        model.close()

    # 65537 has v = 16, so 2^16 is one size too many
    model = Model(lib, FULL)
    load_mod(check, model, 0, 65537)
    check.equal(model.run("NTT", logn=16, mod=0, src0=0, dst0=8), [ST["MOD_ROOT"]],
                "65537 at 2^16")
    check.equal(model.run("INTT", logn=15, mod=0, src0=0, dst0=8), [ST["OK"]], "65537 at 2^15")
    model.close()


def check_elementwise(check, lib, rng):
    model = Model(lib, REDUCED)
    q = PRIMES_31[0]
    p = PRIMES_31[1]
    load_mod(check, model, 1, q)
    load_mod(check, model, 2, p)
    for logn in (5, 8):
        n = 1 << logn
        span = model.buffers(logn)

        def limb(modulus):
            v = [rng.randrange(modulus) for _ in range(n)]
            v[0], v[1], v[2] = 0, modulus - 1, (modulus - 1) // 2
            return np.array(v, dtype=np.int64)

        a, b, c = limb(q), limb(q), limb(q)
        d0, d1 = limb(q), limb(q)
        bp = limb(p)
        bp[3] = (p + 1) // 2
        model.put_limb(0, a, logn)
        model.put_limb(span, b, logn)
        model.put_limb(2 * span, c, logn)
        model.put_limb(3 * span, bp, logn)
        out = 4 * span
        imm = rng.randrange(q)
        expected = {
            "ADD": [(int(x) + int(y)) % q for x, y in zip(a, b)],
            "SUB": [(int(x) - int(y)) % q for x, y in zip(a, b)],
            "MUL": [int(x) * int(y) % q for x, y in zip(a, b)],
            "MAC": [(int(z) + int(x) * int(y)) % q for x, y, z in zip(a, b, c)],
            "SMUL": [int(x) * imm % q for x in a],
        }
        for name, want in expected.items():
            status = model.run(name, logn=logn, mod=1, src0=0, src1=span, src2=2 * span,
                               dst0=out, imm=imm)
            check.equal(status, [ST["OK"]], "%s status logn=%d" % (name, logn))
            check.equal(model.get_limb(out, logn), want, "%s logn=%d" % (name, logn))

        # rescale by the dropped modulus p
        p_inv = pow(p, -1, q)
        want = []
        for x, y in zip(a, bp):
            centered = int(y) if int(y) <= (p - 1) // 2 else int(y) - p
            want.append((int(x) - centered) * p_inv % q)
        check.equal(model.run("RESCALE", logn=logn, mod=1, src0=0, src1=3 * span, dst0=out,
                              imm=p_inv, aux=2), [ST["OK"]], "RESCALE status")
        check.equal(model.get_limb(out, logn), want, "RESCALE logn=%d" % logn)
        centered = [int(y) if int(y) <= (p - 1) // 2 else int(y) - p for y in bp]
        exact = [((int(x) - cy) * pow(p, -1, q)) % q for x, cy in zip(a, centered)]
        check.equal(want, exact, "RESCALE reference self-consistency")

        # key-switch inner product, plain then accumulating
        model.put_limb(out, d0, logn)
        model.put_limb(out + span, d1, logn)
        check.equal(model.run("KSIP", logn=logn, mod=1, src0=0, src1=span, src2=2 * span,
                              dst0=out, dst1=out + span, acc=1), [ST["OK"]], "KSIP acc status")
        check.equal(model.get_limb(out, logn),
                    [(int(z) + int(x) * int(y)) % q for x, y, z in zip(a, b, d0)], "KSIP acc d0")
        check.equal(model.get_limb(out + span, logn),
                    [(int(z) + int(x) * int(y)) % q for x, y, z in zip(a, c, d1)], "KSIP acc d1")
        check.equal(model.run("KSIP", logn=logn, mod=1, src0=0, src1=span, src2=2 * span,
                              dst0=out, dst1=out + span), [ST["OK"]], "KSIP status")
        check.equal(model.get_limb(out + span, logn),
                    [int(x) * int(y) % q for x, y in zip(a, c)], "KSIP d1")

        # in place, and the unit's own IMM check
        check.equal(model.run("ADD", logn=logn, mod=1, src0=0, src1=span, dst0=0), [ST["OK"]],
                    "ADD in place")
        check.equal(model.get_limb(0, logn), expected["ADD"], "ADD in place")
        before = model.get_limb(out, logn)
        check.equal(model.run("SMUL", logn=logn, mod=1, src0=0, dst0=out, imm=q),
                    [ST["ILLEGAL_FIELD"]], "SMUL IMM = q")
        check.equal(model.get_limb(out, logn), before, "SMUL failure writes nothing")
    model.close()


def fast_base_conversion(residues, in_moduli, out_modulus):
    total = 1
    for q in in_moduli:
        total *= q
    s = 0
    for x, q in zip(residues, in_moduli):
        hat = total // q
        s += (x * pow(hat, -1, q) % q) * hat
    return s % out_modulus


def check_array(check, lib, rng):
    model = Model(lib, REDUCED)
    lanes = model.lanes
    group = lanes // model.array_rows
    logn = 6
    n = 1 << logn
    span = model.buffers(logn)
    r = 1 << 64

    in_moduli = [1179649, 786433, 65537, 2013265921]
    out_moduli = [1811939329, 2113929217, 1179649]
    for i, q in enumerate(in_moduli):
        load_mod(check, model, i, q)
    for i, q in enumerate(out_moduli):
        load_mod(check, model, 8 + i, q)

    # base conversion of integers below the input product
    k = len(in_moduli)
    m = len(out_moduli)
    total = 1
    for q in in_moduli:
        total *= q
    values = [rng.randrange(total) for _ in range(n)]
    values[0] = total - 1
    for j, q in enumerate(in_moduli):
        model.put_limb(j * span, [v % q for v in values], logn)
        hat_inv = pow(total // q, -1, q)
        check.equal(model.run("SMUL", logn=logn, mod=j, src0=j * span, dst0=j * span,
                              imm=hat_inv), [ST["OK"]], "BCONV prescale")

    # weights of output i sit in array row i, words 0 .. K - 1
    weights = [[0] * k for _ in range(m)]
    weight_rows = np.zeros((1, lanes), dtype=np.int64)
    for i, p in enumerate(out_moduli):
        for j, q in enumerate(in_moduli):
            weights[i][j] = (total // q) % p * r % p
            weight_rows[0][i * group + j] = weights[i][j]
    weight_addr = 0x30000000
    model.words_write(weight_addr, weight_rows.flatten())
    staging = 40
    check.equal(model.run("LOAD2D", dst0=staging, addr=weight_addr, aux=1024, imm=1), [ST["OK"]],
                "weights LOAD2D")
    check.equal(model.run("ROWLOAD", src0=staging, imm=1, aux=0), [ST["OK"]], "ROWLOAD")
    for i in range(m):
        for j in range(k):
            check.equal(model.lib.dbf_model_rowreg_read(model.handle, i, j), weights[i][j],
                        "row register file word %d of row %d" % (j, i))

    amax = max(in_moduli)
    bmax = max(out_moduli)
    status = model.run("BCONV", logn=logn, mod=8, src0=0, dst0=k * span, imm=k | m << 16,
                       addr=amax | bmax << 32)
    check.equal(status, [ST["OK"]], "BCONV status")
    for i, p in enumerate(out_moduli):
        got = model.get_limb((k + i) * span, logn)
        want = [fast_base_conversion([v % q for q in in_moduli], in_moduli, p) for v in values]
        check.equal(got, want, "BCONV output %d" % i)
        # Eq. 1 leaves v + u Q with 0 <= u < K
        exact = all(any((v + u * total - int(g)) % p == 0 for u in range(k))
                    for v, g in zip(values, got))
        check.expect(exact, "BCONV output %d within K Q of the CRT value" % i)

    # matrix product of signed rows, checked against the exact sum and R^-1
    model2 = Model(lib, FULL)
    lanes = model2.lanes
    q = 1179649
    load_mod(check, model2, 5, q)
    kk = 4608
    count = 16
    amax = (1 << 31) - 1
    bmax = ((1 << 71) - 1) // (kk * amax)
    check.expect(kk * amax * bmax < (1 << 71) <= kk * amax * (bmax + 1), "bound arithmetic")
    data = np.array([[rng.choice([amax, rng.randrange(amax + 1)]) for _ in range(lanes)]
                     for _ in range(kk)], dtype=np.int64)
    weight = [[rng.choice([bmax, -bmax, rng.randrange(-bmax, bmax + 1)]) for _ in range(kk)]
              for _ in range(count)]
    model2.words_write(0x70000000, data.flatten())
    src_buffer = 0
    dst_buffer = 400
    check.equal(model2.run("LOAD2D", dst0=src_buffer, addr=0x70000000, aux=1024, imm=kk),
                [ST["OK"]], "MATMUL data LOAD2D")
    # array row i holds output i, 16 words per scratchpad row
    group = lanes // model2.array_rows
    rowreg_rows = kk // group
    image = np.zeros((rowreg_rows, lanes), dtype=np.int64)
    for i in range(count):
        for j in range(kk):
            image[j // group][i * group + j % group] = weight[i][j] & 0xFFFFFFFF
    model2.words_write(0x50000000, image.flatten())
    stage = 200
    check.equal(model2.run("LOAD2D", dst0=stage, addr=0x50000000, aux=1024, imm=rowreg_rows),
                [ST["OK"]], "MATMUL weights LOAD2D")
    check.equal(model2.run("ROWLOAD", src0=stage, imm=rowreg_rows, aux=0), [ST["OK"]],
                "MATMUL ROWLOAD")
    bounds = amax | bmax << 32
    check.equal(model2.run("MATMUL", mod=5, src0=src_buffer, dst0=dst_buffer,
                           imm=kk | count << 16, addr=amax | (bmax + 1) << 32),
                [ST["OVERFLOW_BOUND"]], "MATMUL K = 4608 just over the bound")
    check.equal(model2.run("MATMUL", mod=5, src0=src_buffer, dst0=dst_buffer,
                           imm=kk | count << 16, addr=bounds), [ST["OK"]],
                "MATMUL K = 4608 at the bound")
    r_inv = pow(r, -1, q)
    peak = 0
    # exact sums from two int64 products of 16-bit data halves
    weight_matrix = np.array(weight, dtype=np.int64)
    high = weight_matrix @ (data >> 16)
    low = weight_matrix @ (data & 0xFFFF)
    for i in range(count):
        row = dst_buffer * model2.rows_per_buffer + i
        got = [model2.spm_read(row, lane) for lane in range(lanes)]
        sums = [int(high[i][c]) * 65536 + int(low[i][c]) for c in range(lanes)]
        peak = max(peak, max(abs(s) for s in sums))
        check.equal(got, [s * r_inv % q for s in sums], "MATMUL output row %d" % i)
    check.expect(peak < 1 << 71, "MATMUL sums inside 72 bits")
    check.equal(model2.run("MATMUL", mod=5, src0=src_buffer, dst0=dst_buffer,
                           imm=4609 | count << 16, addr=1), [ST["K_RANGE"]], "MATMUL K = 4609")
    check.equal(model2.run("MATMUL", mod=5, src0=src_buffer, dst0=dst_buffer,
                           imm=63 | count << 16, addr=1), [ST["K_RANGE"]], "MATMUL K = 63")
    check.equal(model2.run("MATMUL", mod=5, src0=src_buffer, dst0=dst_buffer,
                           imm=kk | 17 << 16, addr=1), [ST["K_RANGE"]],
                "MATMUL weights beyond the row register file")
    check.equal(model2.run("MATMUL", mod=5, src0=src_buffer, dst0=src_buffer + 10,
                           imm=kk | count << 16, addr=1), [ST["OVERLAP"]], "MATMUL overlap")
    check.equal(model2.run("BCONV", logn=13, mod=5, src0=0, dst0=500, imm=16 | 1 << 16,
                           addr=1), [ST["K_RANGE"]], "BCONV K = 16")
    model2.close()
    model.close()


def check_weight_placement(check, lib, rng):
    """weights of more outputs than array rows in both modes, filled by two ROWLOADs"""
    model = Model(lib, REDUCED)
    lanes = model.lanes
    group = lanes // model.array_rows
    r = 1 << 64
    moduli = [1179649, 786433, 2013265921, 1811939329, 2113929217, 65537, 7340033, 13631489,
              23068673, 104857601, 113246209]
    for i, q in enumerate(moduli):
        load_mod(check, model, i, q)
    amax = (1 << 31) - 1
    bmax = 1 << 31
    for opcode, k in (("BCONV", 5), ("BCONV", 13), ("MATMUL", 64)):
        for split in (0, 1):
            per_row = model.array_rows // 2 if split else model.array_rows
            m = 2 * per_row + 3
            weights = [[rng.randrange(-bmax, bmax) for _ in range(k)] for _ in range(m)]
            weights[0][0] = -bmax
            words = -(-m // per_row) * k
            rows = -(-words // group)
            rows += rows % model.rows_per_buffer
            files = [[rng.randrange(1 << 32) for _ in range(rows * group)]
                     for _ in range(model.array_rows)]
            for i in range(m):
                for j in range(k):
                    files[i % per_row][(i // per_row) * k + j] = weights[i][j] & 0xFFFFFFFF
            staging = 40
            for row in range(rows):
                model.words_write(0x40000000 + 1024 * row,
                                  [files[b // group][row * group + b % group] for b in range(lanes)])
            what = "%s K %d M %d split %d" % (opcode, k, m, split)
            check.equal(model.run("LOAD2D", dst0=staging, addr=0x40000000, aux=1024, imm=rows),
                        [ST["OK"]], what + " weights LOAD2D")
            half = rows // 2 // model.rows_per_buffer * model.rows_per_buffer
            check.equal(model.run("ROWLOAD", src0=staging, imm=half, aux=0), [ST["OK"]],
                        what + " first ROWLOAD")
            check.equal(model.run("ROWLOAD", src0=staging + half // model.rows_per_buffer,
                                  imm=rows - half, aux=half * group), [ST["OK"]],
                        what + " second ROWLOAD")
            if opcode == "BCONV":
                logn = 5
                n = 1 << logn
                span = model.buffers(logn)
                data = [[rng.randrange(amax + 1) for _ in range(n)] for _ in range(k)]
                for j in range(k):
                    model.put_limb(j * span, data[j], logn)
                status = model.run("BCONV", logn=logn, mod=0, src0=0, dst0=k * span,
                                   imm=k | m << 16, addr=amax | bmax << 32, split=split)
                check.equal(status, [ST["OK"]], what + " status")
                for i in range(m):
                    q = moduli[i]
                    want = [sum(weights[i][j] * data[j][e] for j in range(k)) * pow(r, -1, q) % q
                            for e in range(n)]
                    check.equal(model.get_limb((k + i) * span, logn), want,
                                what + " output %d" % i)
            else:
                q = moduli[2]
                data = [[rng.randrange(amax + 1) for _ in range(lanes)] for _ in range(k)]
                for row in range(k):
                    model.words_write(0x48000000 + 1024 * row, data[row])
                check.equal(model.run("LOAD2D", dst0=0, addr=0x48000000, aux=1024, imm=k),
                            [ST["OK"]], what + " data LOAD2D")
                destination = k // model.rows_per_buffer
                status = model.run("MATMUL", mod=2, src0=0, dst0=destination, imm=k | m << 16,
                                   addr=amax | bmax << 32, split=split)
                check.equal(status, [ST["OK"]], what + " status")
                for i in range(m):
                    want = [sum(weights[i][j] * data[j][e] for j in range(k)) * pow(r, -1, q) % q
                            for e in range(lanes)]
                    got = [model.spm_read(destination * model.rows_per_buffer + i, lane)
                           for lane in range(lanes)]
                    check.equal(got, want, what + " output row %d" % i)
    model.close()


def poly_automorphism(a, k, q):
    n = len(a)
    out = [0] * n
    for i, v in enumerate(a):
        t = i * k % (2 * n)
        if t < n:
            out[t] = int(v) % q
        else:
            out[t - n] = (-int(v)) % q
    return out


def check_automorphism(check, lib, rng):
    for build, logn in ((REDUCED, 7), (FULL, 13)):
        model = Model(lib, build)
        q = 786433
        load_mod(check, model, 0, q)
        n = 1 << logn
        span = model.buffers(logn)
        a = np.array([rng.randrange(q) for _ in range(n)], dtype=np.int64)
        model.put_limb(0, a, logn)
        for k in (1, 5, 2 * n - 1, rng.randrange(n) * 2 + 1):
            check.equal(model.run("AUTO", logn=logn, mod=0, src0=0, dst0=span, imm=k),
                        [ST["OK"]], "AUTO status k=%d" % k)
            coeff = model.get_limb(span, logn)
            check.equal(coeff, poly_automorphism(a, k, q), "AUTO coefficient k=%d" % k)
            evaluation, _ = negacyclic_reference(a, q, logn)
            model.put_limb(2 * span, evaluation, logn)
            check.equal(model.run("AUTO", logn=logn, mod=0, form=1, src0=2 * span,
                                  dst0=3 * span, imm=k), [ST["OK"]], "AUTO eval status")
            want, _ = negacyclic_reference(poly_automorphism(a, k, q), q, logn)
            check.equal(model.get_limb(3 * span, logn), want, "AUTO evaluation k=%d" % k)
        check.equal(model.run("AUTO", logn=logn, mod=0, src0=0, dst0=0, imm=3),
                    [ST["OVERLAP"]], "AUTO in place")
        check.equal(model.run("AUTO", logn=logn, mod=0, src0=0, dst0=span, imm=4),
                    [ST["ILLEGAL_FIELD"]], "AUTO even k")
        check.equal(model.run("AUTO", logn=logn, mod=0, src0=0, dst0=span, imm=2 * n + 1),
                    [ST["ILLEGAL_FIELD"]], "AUTO k beyond 2N")
        model.close()


def check_power_of_two(check, lib, rng):
    model = Model(lib, FULL)
    for i, p in enumerate(PRIMES_31):
        load_mod(check, model, 10 + i, p)
    for logn, beta in ((13, 1), (14, 7), (16, 6), (16, 7), (15, 22), (16, 23), (16, 31),
                       (13, 31)):
        n = 1 << logn
        span = model.buffers(logn)
        m = 1
        while 31 * m <= 2 * beta + logn + 1:
            m += 1
        check.expect(m <= 3, "scratch count")
        a = [rng.randrange(1 << beta) for _ in range(n)]
        a[0] = (1 << beta) - 1
        a[1] = 1 << (beta - 1)
        model.put_limb(0, a, logn)
        check.equal(model.run("P2LIFT", logn=logn, mod=10, src0=0, dst0=span, imm=beta),
                    [ST["OK"]], "P2LIFT status beta=%d" % beta)
        centered = [v - (1 << beta) if v >= 1 << (beta - 1) else v for v in a]
        for i in range(m):
            p = PRIMES_31[i]
            check.equal(model.get_limb(span + i * span, logn), [c % p for c in centered],
                        "P2LIFT limb %d beta=%d logn=%d" % (i, beta, logn))

        # recovery of centered values up to half the scratch product
        product = 1
        for p in PRIMES_31[:m]:
            product *= p
        values = [rng.randrange(-(product // 2), product // 2 + 1) for _ in range(n)]
        values[0] = product // 2
        values[1] = -(product // 2)
        for i in range(m):
            model.put_limb(span + i * span, [v % PRIMES_31[i] for v in values], logn)
        out = (m + 1) * span
        check.equal(model.run("P2RECOVER", logn=logn, mod=10, src0=span, dst0=out, imm=beta),
                    [ST["OK"]], "P2RECOVER status")
        check.equal(model.get_limb(out, logn), [v % (1 << beta) for v in values],
                    "P2RECOVER beta=%d logn=%d" % (beta, logn))

    # beta 0 moves no data
    logn = 13
    model.put_limb(0, [7] * (1 << logn), logn)
    model.put_limb(1, [9] * (1 << logn), logn)
    check.equal(model.run("P2LIFT", logn=logn, mod=10, src0=0, dst0=1, imm=0), [ST["OK"]],
                "P2LIFT beta 0")
    check.equal(model.get_limb(1, logn), [9] * (1 << logn), "P2LIFT beta 0 writes nothing")
    check.equal(model.run("P2RECOVER", logn=logn, mod=10, src0=0, dst0=1, imm=0), [ST["OK"]],
                "P2RECOVER beta 0")
    check.equal(model.get_limb(1, logn), [9] * (1 << logn), "P2RECOVER beta 0 writes nothing")
    check.equal(model.run("P2LIFT", logn=logn, mod=10, src0=0, dst0=1, imm=32),
                [ST["BETA_RANGE"]], "beta 32")

    # a destination may meet a source only limb for limb, here on limbs of two buffers
    logn = 14
    span = model.buffers(logn)
    source = 8 * span
    for dst0, status in ((source + 1, "OVERLAP"), (source - 1, "OVERLAP"), (source - 5, "OVERLAP"),
                         (source, "OK"), (source - span, "OK"), (source - 2 * span, "OK"),
                         (source - 3 * span, "OK"), (source + span, "OK")):
        model.put_limb(source, [5] * (1 << logn), logn)
        check.equal(model.run("P2LIFT", logn=logn, mod=10, src0=source, dst0=dst0, imm=31),
                    [ST[status]], "P2LIFT SRC0 %d DST0 %d" % (source, dst0))
    model.put_limb(source + 2, [6] * (1 << logn), logn)
    check.equal(model.run("P2LIFT", logn=logn, mod=10, src0=source, dst0=source + 1, imm=31),
                [ST["OVERLAP"]], "P2LIFT rejected")
    check.equal(model.get_limb(source + 2, logn), [6] * (1 << logn), "P2LIFT rejected writes nothing")
    for dst0, status in ((source + 1, "OVERLAP"), (source - 1, "OVERLAP"), (source + 5, "OVERLAP"),
                         (source, "OK"), (source + span, "OK"), (source + 2 * span, "OK"),
                         (source + 3 * span, "OK"), (source - span, "OK")):
        for i in range(3):
            model.put_limb(source + i * span, [3] * (1 << logn), logn)
        check.equal(model.run("P2RECOVER", logn=logn, mod=10, src0=source, dst0=dst0, imm=31),
                    [ST[status]], "P2RECOVER SRC0 %d DST0 %d" % (source, dst0))
    model.close()

    # product of two power-of-two limbs through lift, NTT, MUL, INTT and recovery
    model = Model(lib, REDUCED)
    for i, p in enumerate(PRIMES_31):
        load_mod(check, model, i, p)
    for logn, beta in ((5, 31), (8, 12), (8, 31)):
        n = 1 << logn
        span = model.buffers(logn)
        m = 1
        while 31 * m <= 2 * beta + logn + 1:
            m += 1
        a = [rng.randrange(1 << beta) for _ in range(n)]
        b = [rng.randrange(1 << beta) for _ in range(n)]
        ca = [v - (1 << beta) if v >= 1 << (beta - 1) else v for v in a]
        cb = [v - (1 << beta) if v >= 1 << (beta - 1) else v for v in b]
        product = [0] * n
        for i in range(n):
            for j in range(n):
                t = i + j
                if t < n:
                    product[t] += ca[i] * cb[j]
                else:
                    product[t - n] -= ca[i] * cb[j]
        model.put_limb(0, a, logn)
        model.put_limb(span, b, logn)
        base_a, base_b, base_c = 2 * span, 6 * span, 10 * span
        model.run("P2LIFT", logn=logn, mod=0, src0=0, dst0=base_a, imm=beta)
        model.run("P2LIFT", logn=logn, mod=0, src0=span, dst0=base_b, imm=beta)
        for i in range(m):
            sa, sb, sc = base_a + i * span, base_b + i * span, base_c + i * span
            model.run("NTT", logn=logn, mod=i, src0=sa, dst0=sa)
            model.run("NTT", logn=logn, mod=i, src0=sb, dst0=sb)
            model.run("MUL", logn=logn, mod=i, src0=sa, src1=sb, dst0=sc)
            model.run("INTT", logn=logn, mod=i, src0=sc, dst0=sc)
        out = 14 * span
        check.equal(model.run("P2RECOVER", logn=logn, mod=0, src0=base_c, dst0=out, imm=beta),
                    [ST["OK"]], "product recovery status")
        check.equal(model.get_limb(out, logn), [v % (1 << beta) for v in product],
                    "power-of-two product beta=%d logn=%d" % (beta, logn))
    model.close()


def check_shake(check, lib, rng):
    import ctypes
    for length in list(range(0, 340, 7)) + [167, 168, 169, 336, 1000]:
        message = bytes(rng.randrange(256) for _ in range(length))
        out_len = rng.choice([1, 32, 168, 169, 500, 2000])
        source = ctypes.create_string_buffer(message, max(1, length))
        out = ctypes.create_string_buffer(out_len)
        lib.dbf_model_shake128(ctypes.cast(source, ctypes.POINTER(ctypes.c_uint8)), length,
                               ctypes.cast(out, ctypes.POINTER(ctypes.c_uint8)), out_len)
        check.equal(list(out.raw), list(hashlib.shake_128(message).digest(out_len)),
                    "SHAKE128 length %d" % length)


def keyexp_reference(seed_words, key, digit, limb, q, rows, lanes):
    bits = q.bit_length() + 3
    limit = (1 << bits) // q * q
    base = b"".join(w.to_bytes(4, "little") for w in seed_words)
    base += key.to_bytes(2, "little") + bytes([digit, limb]) + q.to_bytes(4, "little")
    out = [0] * (rows * lanes)
    for g in range(rows // 2):
        message = base + g.to_bytes(2, "little")
        size = 8 * lanes * bits // 8 + 64
        while True:
            stream = int.from_bytes(hashlib.shake_128(message).digest(size), "little")
            kept = []
            position = 0
            while len(kept) < 2 * lanes and position + bits <= 8 * size:
                candidate = (stream >> position) & ((1 << bits) - 1)
                position += bits
                if candidate < limit:
                    kept.append(candidate % q)
            if len(kept) == 2 * lanes:
                break
            size *= 2
        for index, value in enumerate(kept):
            out[(index % lanes) * rows + 2 * g + index // lanes] = value
    return out


def check_keyexp(check, lib, rng):
    for build, logn, q in ((REDUCED, 6, 65537), (REDUCED, 8, 2013265921), (FULL, 13, 1179649),
                           (FULL, 13, int(galois.next_prime(1 << 30)))):
        model = Model(lib, build)
        check.equal(model.load_modulus(4, q, 1, 1), [ST["OK"]], "MODLOAD %d" % q)
        seed = [rng.randrange(1 << 32) for _ in range(8)]
        seed_buffer = 3
        for lane, w in enumerate(seed):
            model.spm_write(seed_buffer * model.rows_per_buffer, lane, w)
        key, digit, limb = rng.randrange(1 << 16), rng.randrange(256), rng.randrange(256)
        span = model.buffers(logn)
        dst = 8
        check.equal(model.run("KEYEXP", logn=logn, mod=4, src0=seed_buffer, dst0=dst,
                              imm=key | digit << 16 | limb << 24), [ST["OK"]], "KEYEXP status")
        got = model.get_limb(dst, logn)
        want = keyexp_reference(seed, key, digit, limb, q, model.rows(logn), model.lanes)
        check.equal(got, want, "KEYEXP q=%d logn=%d" % (q, logn))
        check.expect(all(0 <= int(v) < q for v in got), "KEYEXP range")
        # a different digit gives a different limb
        model.run("KEYEXP", logn=logn, mod=4, src0=seed_buffer, dst0=dst + span,
                  imm=key | (digit ^ 1) << 16 | limb << 24)
        check.expect(not np.array_equal(model.get_limb(dst + span, logn), got),
                     "KEYEXP digit separation")
        model.close()


def check_control(check, lib, rng):
    model = Model(lib, REDUCED)
    q = 786433
    logn = 6
    span = model.buffers(logn)
    st = ST
    check.equal(model.run("NTT", logn=logn, mod=0, src0=0, dst0=span),
                [st["MOD_NOT_LOADED"]], "NTT before MODLOAD")
    check.equal(model.load_modulus(0, q + 1, 1, 1), [st["ILLEGAL_FIELD"]], "even q")
    check.equal(model.load_modulus(0, 65537, 1, 1), [st["OK"]], "q = 65537 accepted")
    check.equal(model.load_modulus(0, 65535, 1, 1), [st["ILLEGAL_FIELD"]], "q below 2^16")
    check.equal(model.load_modulus(0, q, q, 1), [st["ILLEGAL_FIELD"]], "root not below q")
    check.equal(model.load_modulus(0, q, 1, 1, {5: 1}), [st["ILLEGAL_FIELD"]],
                "reserved record word")
    load_mod(check, model, 0, q)
    check.equal(model.run(0x00), [st["ILLEGAL_OPCODE"]], "opcode 0")
    check.equal(model.run(0x27, logn=logn), [st["ILLEGAL_OPCODE"]], "opcode 0x27")
    check.equal(model.run("FENCE"), [st["OK"]], "FENCE")
    check.equal(model.run("FENCE", raw=1 << 14), [st["ILLEGAL_FIELD"]], "reserved bit 14")
    check.equal(model.run("ADD", logn=logn, mod=0, acc=1), [st["ILLEGAL_FIELD"]], "ADD with ACC")
    check.equal(model.run("ADD", logn=logn, mod=0, csel=1), [st["ILLEGAL_FIELD"]],
                "CSEL outside a pair")
    check.equal(model.run("ADD", logn=logn, mod=0, dst0=model.num_buffers - 1),
                [st["BUFFER_RANGE"]], "span past the row space")
    check.equal(model.run("ADD", logn=4, mod=0), [st["LOGN_RANGE"]], "LOGN below the range")
    check.equal(model.run("ADD", logn=logn, mod=1), [st["MOD_NOT_LOADED"]], "MOD not loaded")
    check.equal(model.run("LOAD", logn=logn, addr=512), [st["ILLEGAL_FIELD"]],
                "LOAD misaligned")
    check.equal(model.run("KSIP", logn=logn, mod=0, dst0=0, dst1=0), [st["OVERLAP"]],
                "KSIP destinations overlap")
    check.equal(model.run("LOAD2D", dst0=0, addr=0, aux=1024, imm=0), [st["ILLEGAL_FIELD"]],
                "LOAD2D of no rows")
    check.equal(model.run("P2LIFT", logn=logn, mod=63, imm=31), [st["ILLEGAL_FIELD"]],
                "scratch moduli past the table")

    # memory faults poison the destination
    image = [rng.randrange(q) for _ in range(1 << logn)]
    model.words_write(0x100000, image)
    model.lib.dbf_model_mem_error(model.handle, 0x100000 + 100, 4, 2)
    check.equal(model.run("LOAD", logn=logn, dst0=5, addr=0x100000), [st["AXI_SLVERR"]],
                "LOAD SLVERR")
    check.expect(model.poisoned(5) and not model.spm_defined(5 * model.rows_per_buffer),
                 "failed LOAD poisons and undefines")
    check.equal(model.run("NTT", logn=logn, mod=0, src0=5, dst0=9), [st["POISONED"]],
                "poisoned source")
    model.lib.dbf_model_mem_error_clear(model.handle)
    model.lib.dbf_model_mem_error(model.handle, 0x100000, 1, 3)
    check.equal(model.run("LOAD", logn=logn, dst0=5, addr=0x100000), [st["AXI_DECERR"]],
                "LOAD DECERR")
    model.lib.dbf_model_mem_error_clear(model.handle)
    check.equal(model.run("LOAD", logn=logn, dst0=5, addr=0x100000), [st["OK"]], "LOAD again")
    check.expect(not model.poisoned(5), "OK clears poison")
    model.lib.dbf_model_mem_error(model.handle, 0x200000, 64, 2)
    model.words_write(0x200000, [1] * (1 << logn))
    check.equal(model.run("STORE", logn=logn, src0=5, addr=0x200000), [st["AXI_SLVERR"]],
                "STORE SLVERR")
    check.equal(list(model.words_read(0x200000, 1 << logn)), [1] * (1 << logn),
                "a failed burst writes nothing")
    model.lib.dbf_model_mem_error_clear(model.handle)

    # a load that waited for an overlapping failed store takes its status
    model.lib.dbf_model_mem_hold_failed_stores(model.handle, 1)
    model.lib.dbf_model_mem_error(model.handle, 0x200000 + 4 * (1 << logn) - 64, 64, 2)
    check.equal(model.run("STORE", logn=logn, src0=5, addr=0x200000), [st["AXI_SLVERR"]],
                "STORE SLVERR in its last beat")
    model.lib.dbf_model_mem_error_clear(model.handle)
    check.equal(model.run("LOAD", logn=logn, dst0=6, addr=0x200000), [st["AXI_SLVERR"]],
                "LOAD released by a failed store")
    check.expect(model.poisoned(6), "released LOAD poisons its destination")
    check.equal(model.run("LOAD", logn=logn, dst0=7, addr=0x280000), [st["OK"]],
                "LOAD beside the failed store")
    model.lib.dbf_model_mem_hold_failed_stores(model.handle, 0)
    check.equal(model.run("LOAD", logn=logn, dst0=6, addr=0x200000), [st["OK"]],
                "LOAD once the failed store is no longer held")

    # 2-D transfers by row
    rows = 3
    for i in range(rows):
        model.words_write(0x300000 + 4096 * i, [i * 1000 + lane for lane in range(model.lanes)])
    check.equal(model.run("LOAD2D", dst0=20, addr=0x300000, aux=4096, imm=rows), [st["OK"]],
                "LOAD2D")
    first = 20 * model.rows_per_buffer
    check.equal([model.spm_read(first + i, 7) for i in range(rows)],
                [i * 1000 + 7 for i in range(rows)], "LOAD2D rows")
    check.equal(model.run("STORE2D", src0=20, addr=0x400000, aux=2048, imm=rows), [st["OK"]],
                "STORE2D")
    check.equal(list(model.words_read(0x400000 + 2048 * 2, model.lanes)),
                [2000 + lane for lane in range(model.lanes)], "STORE2D rows")

    # chained pairs
    a = [rng.randrange(q) for _ in range(1 << logn)]
    b = [rng.randrange(q) for _ in range(1 << logn)]
    model.put_limb(0, a, logn)
    model.put_limb(span, b, logn)
    check.equal(model.run("NTT", logn=logn, mod=0, src0=0, dst0=2 * span), [st["OK"]], "NTT")
    check.equal(model.run("MUL", logn=logn, mod=0, src0=2 * span, src1=span, dst0=3 * span),
                [st["OK"]], "MUL")
    want = model.get_limb(3 * span, logn)
    check.equal(model.exec(encode("NTT", chain=1, logn=logn, mod=0, src0=0), 1), [],
                "producer held")
    check.equal(model.exec(encode("MUL", logn=logn, mod=0, csel=0, src1=span, dst0=4 * span), 1),
                [st["OK"], st["OK"]], "NTT into MUL")
    check.equal(model.get_limb(4 * span, logn), want, "chained result")
    smul_imm = 12345
    model.put_limb(5 * span, a, logn)
    check.equal(model.run("SMUL", logn=logn, mod=0, src0=5 * span, dst0=6 * span, imm=smul_imm),
                [st["OK"]], "SMUL")
    check.equal(model.run("INTT", logn=logn, mod=0, src0=6 * span, dst0=6 * span), [st["OK"]],
                "INTT")
    want = model.get_limb(6 * span, logn)
    model.exec(encode("SMUL", chain=1, logn=logn, mod=0, src0=5 * span, imm=smul_imm), 2)
    check.equal(model.exec(encode("INTT", logn=logn, mod=0, dst0=5 * span), 2),
                [st["OK"], st["OK"]], "in-place SMUL into INTT")
    check.equal(model.get_limb(5 * span, logn), want, "in-place chained result")
    model.exec(encode("NTT", chain=1, logn=logn, mod=0, src0=0), 0)
    check.equal(model.exec(encode("AUTO", logn=logn, mod=0, imm=3, dst0=7 * span), 0),
                [st["CHAIN"], st["CHAIN_PARTNER"]], "unlisted path")
    model.exec(encode("NTT", chain=1, logn=logn, mod=0, src0=0), 0)
    check.equal(model.exec(encode("MUL", logn=logn + 1, mod=0, src1=span, dst0=7 * span), 0),
                [st["CHAIN"], st["CHAIN_PARTNER"]], "LOGN differs")
    model.exec(encode("NTT", chain=1, logn=logn, mod=0, src0=0), 0)
    check.equal(model.exec(encode("SMUL", logn=logn, mod=0, csel=1, dst0=7 * span, imm=1), 0),
                [st["CHAIN"], st["CHAIN_PARTNER"]], "CSEL names an unread source")
    model.exec(encode("NTT", chain=1, logn=logn, mod=7, src0=0), 0)
    check.equal(model.exec(encode("SMUL", logn=logn, mod=0, dst0=7 * span, imm=1), 0),
                [st["MOD_NOT_LOADED"], st["CHAIN_PARTNER"]], "producer fails decode")
    model.exec(encode("NTT", chain=1, logn=logn, mod=0, src0=0), 0)
    check.equal(model.exec(encode("SMUL", logn=logn, mod=0, dst0=7 * span, imm=q), 0),
                [st["CHAIN_PARTNER"], st["ILLEGAL_FIELD"]], "consumer fails in its unit")
    check.expect(not model.spm_defined(7 * span * model.rows_per_buffer),
                 "failed pair leaves its destination undefined")
    model.lib.dbf_model_set_units(model.handle, 0x1FF & ~(1 << 5))
    check.equal(model.run("AUTO", logn=logn, mod=0, imm=3, src0=0, dst0=7 * span),
                [st["UNIT_ABSENT"]], "absent unit")
    model.close()

    # exchange between two linked models
    sender = Model(lib, REDUCED)
    receiver = Model(lib, REDUCED)
    sender.lib.dbf_model_set_cluster_id(sender.handle, 1)
    receiver.lib.dbf_model_set_cluster_id(receiver.handle, 2)
    lib.dbf_model_xch_link(sender.handle, receiver.handle)
    data = [rng.randrange(1 << 31) for _ in range(1 << logn)]
    sender.put_limb(0, data, logn)
    check.equal(sender.run("SEND", logn=logn, src0=0, aux=2, imm=77), [st["OK"]], "SEND")
    check.equal(receiver.run("RECV", logn=logn, dst0=3, aux=1, imm=77), [st["OK"]], "RECV")
    check.equal(receiver.get_limb(3, logn), data, "exchanged limb")
    check.equal(receiver.run("RECV", logn=logn, dst0=3, aux=1, imm=77), [st["XCH_TIMEOUT"]],
                "RECV with nothing sent")
    check.expect(receiver.poisoned(3), "failed RECV poisons")
    sender.run("SEND", logn=logn + 1, src0=0, aux=2, imm=78)
    check.equal(receiver.run("RECV", logn=logn, dst0=3, aux=1, imm=78), [st["XCH_PROTOCOL"]],
                "RECV of a limb of another size")
    sender.close()
    receiver.close()


ELEMENTWISE_READS = {"ADD": 2, "SUB": 2, "MUL": 2, "MAC": 3, "SMUL": 1, "RESCALE": 2, "KSIP": 3}


def check_chains(check, lib, rng):
    """every listed pair against the same two instructions run through a buffer"""
    model = Model(lib, REDUCED)
    logn = 6
    n = 1 << logn
    q = 786433
    load_mod(check, model, 0, q)
    load_mod(check, model, 1, 65537)
    load_mod(check, model, 2, PRIMES_31[0])
    for lane in range(8):
        model.spm_write(24 * model.rows_per_buffer, lane, rng.randrange(1 << 32))
    beta = 9
    sources = (0, 2, 4)
    temp, pair_out, sequence_out = 14, 16, 18
    pair_out1, sequence_out1 = 20, 22

    def producer_fields(name, consumer):
        scratch = name == "P2LIFT" or consumer == "P2RECOVER"
        fields = dict(logn=logn, mod=2 if scratch else 0, src0=0)
        if name in ELEMENTWISE_READS:
            fields.update(src1=2, src2=4, imm=rng.randrange(q), aux=1)
        if name == "KEYEXP":
            fields.update(src0=24, imm=rng.randrange(1 << 32))
        if name == "P2LIFT":
            fields.update(imm=beta)
        return fields

    def consumer_fields(name, csel, producer):
        scratch = name == "P2RECOVER" or producer == "P2LIFT"
        fields = dict(logn=logn, mod=2 if scratch else 0, src0=0, src1=2, src2=4)
        if name in ELEMENTWISE_READS:
            fields.update(imm=rng.randrange(q), aux=1)
        if name == "KSIP":
            fields.update(acc=1)
        if name == "P2RECOVER":
            fields.update(imm=beta)
        return fields

    paths = []
    for producer in ("NTT", "INTT"):
        for consumer, reads in ELEMENTWISE_READS.items():
            paths += [(producer, consumer, csel) for csel in range(reads)]
        paths.append((producer, "P2RECOVER", 0))
    for producer in ("ADD", "SUB", "MUL", "MAC", "SMUL", "RESCALE"):
        paths += [(producer, "NTT", 0), (producer, "INTT", 0)]
    for consumer, reads in ELEMENTWISE_READS.items():
        if consumer != "RESCALE":
            paths += [("KEYEXP", consumer, csel) for csel in range(reads)]
    paths.append(("P2LIFT", "NTT", 0))

    for producer, consumer, csel in paths:
        what = "%s into %s by SRC%d" % (producer, consumer, csel)
        for buffer in sources:
            model.put_limb(buffer, [rng.randrange(q) for _ in range(n)], logn)
        accumulator = [rng.randrange(q) for _ in range(n)]
        accumulator1 = [rng.randrange(q) for _ in range(n)]
        for buffer in (pair_out, sequence_out):
            model.put_limb(buffer, accumulator, logn)
        for buffer in (pair_out1, sequence_out1):
            model.put_limb(buffer, accumulator1, logn)
        first = producer_fields(producer, consumer)
        second = consumer_fields(consumer, csel, producer)

        check.equal(model.run(producer, dst0=temp, **first), [ST["OK"]], what + " alone")
        alone = dict(second)
        alone["src%d" % csel] = temp
        check.equal(model.run(consumer, dst0=sequence_out, dst1=sequence_out1, **alone),
                    [ST["OK"]], what + " consumer alone")

        check.equal(model.exec(encode(producer, chain=1, **first), 3), [], what + " held")
        second["src%d" % csel] = 0x7777
        status = model.exec(encode(consumer, csel=csel, dst0=pair_out, dst1=pair_out1,
                                   **second), 3)
        check.equal(status, [ST["OK"], ST["OK"]], what + " statuses")
        check.equal(model.get_limb(pair_out, logn), model.get_limb(sequence_out, logn), what)
        if consumer == "KSIP":
            check.equal(model.get_limb(pair_out1, logn), model.get_limb(sequence_out1, logn),
                        what + " second destination")
    check.expect(len(paths) == 58, "pair path count %d" % len(paths))
    model.close()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True)
    parser.add_argument("--seed", type=int, default=20261)
    args = parser.parse_args()

    lib = load_library(args.lib)
    rng = random.Random(args.seed)
    check = Checker()
    for name, step in (("shake", check_shake), ("transforms", check_transforms),
                       ("elementwise", check_elementwise), ("array", check_array),
                       ("weights", check_weight_placement),
                       ("automorphism", check_automorphism),
                       ("power-of-two", check_power_of_two), ("keyexp", check_keyexp),
                       ("control", check_control), ("chains", check_chains)):
        before = check.failed
        step(check, lib, rng)
        print("%-13s %s" % (name, "ok" if check.failed == before else "FAILED"))
    print("%d checks passed, %d failed" % (check.passed, check.failed))
    return 0 if check.failed == 0 and check.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
