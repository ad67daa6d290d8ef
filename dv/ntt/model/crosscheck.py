#!/usr/bin/env python3
"""Cross-check of the NTT reference model against galois at small sizes."""

import ctypes
import os
import random
import subprocess
import sys
import tempfile

try:
    import galois
    import numpy as np
except ImportError:
    sys.stderr.write("crosscheck: the Python package galois is required (pip install galois)\n")
    print("0 passed, 1 failed")
    sys.exit(1)

HERE = os.path.dirname(os.path.abspath(__file__))
U64 = ctypes.c_uint64
INT = ctypes.c_int
P64 = ctypes.POINTER(U64)

# flat memory for the job model, addresses below MEM_BYTES
MEMORY_GLUE = r"""
#include <stdint.h>
#include <stdlib.h>
#define MEM_WORDS (1u << 21)
static uint64_t *memory;
static uint64_t *words(void)
{
  if (!memory)
    memory = (uint64_t *)calloc(MEM_WORDS, sizeof(uint64_t));
  return memory;
}
uint64_t frs_ntt_mem_rd64(uint64_t addr) { return words()[(addr >> 3) % MEM_WORDS]; }
void frs_ntt_mem_wr64(uint64_t addr, uint64_t value) { words()[(addr >> 3) % MEM_WORDS] = value; }
"""
MEM_BYTES = 8 << 21

OK, BAD_JOB, PARAM, INPUT_RANGE = 0, 1, 2, 3


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"MISMATCH {what}")


def build_model(work):
    glue = os.path.join(work, "memory.c")
    with open(glue, "w") as handle:
        handle.write(MEMORY_GLUE)
    lib = os.path.join(work, "libfrsnttmodel.so")
    subprocess.run(["gcc", "-shared", "-fPIC", "-O2", "-Wall", "-Wextra", "-Werror",
                    os.path.join(HERE, "frs_ntt_model.c"), glue, "-o", lib], check=True)
    model = ctypes.CDLL(lib)
    signatures = {
        "frs_ntt_mem_rd64": (U64, [U64]),
        "frs_ntt_mem_wr64": (None, [U64, U64]),
        "frs_ntt_m_powmod": (U64, [U64, U64, U64]),
        "frs_ntt_m_is_prime": (INT, [U64]),
        "frs_ntt_m_prime": (U64, [INT, INT]),
        "frs_ntt_m_small_prime": (U64, [INT, INT]),
        "frs_ntt_m_find_psi": (U64, [U64, INT, U64]),
        "frs_ntt_m_composite": (U64, [INT, P64]),
        "frs_ntt_m_forward": (None, [P64, INT, U64, U64]),
        "frs_ntt_m_inverse": (None, [P64, INT, U64, U64]),
        "frs_ntt_m_pass1": (None, [P64, P64, INT, INT, U64, U64]),
        "frs_ntt_m_write_params": (None, [U64, INT, INT, INT, INT]),
        "frs_ntt_m_fill": (None, [U64, U64, INT, INT, INT, INT]),
        "frs_ntt_m_fill_marker": (None, [U64, U64]),
        "frs_ntt_m_job_new": (INT, [INT]),
        "frs_ntt_m_job_free": (None, [INT]),
        "frs_ntt_m_job_set": (None, [INT, INT, INT, INT, INT, U64, U64, U64, U64]),
        "frs_ntt_m_job_validate": (INT, [INT]),
        "frs_ntt_m_job_corrupt_scratch": (None, [INT, INT, INT, U64]),
        "frs_ntt_m_job_run": (INT, [INT, INT]),
        "frs_ntt_m_job_status": (INT, [INT]),
        "frs_ntt_m_job_limb": (INT, [INT]),
        "frs_ntt_m_job_phase": (INT, [INT]),
        "frs_ntt_m_job_check": (INT, [INT]),
        "frs_ntt_m_job_dst_word": (U64, [INT, INT, INT]),
        "frs_ntt_m_job_scr_word": (U64, [INT, INT]),
        "frs_ntt_m_job_check_dst": (INT, [INT, INT, INT, INT]),
        "frs_ntt_m_job_check_scr": (INT, [INT, INT]),
    }
    for name, (result, args) in signatures.items():
        function = getattr(model, name)
        function.restype = result
        function.argtypes = args
    return model


def limb_array(values):
    return (U64 * len(values))(*values)


def model_transform(model, values, log_n, q, psi, inverse):
    data = limb_array(values)
    if inverse:
        model.frs_ntt_m_inverse(data, log_n, q, psi)
    else:
        model.frs_ntt_m_forward(data, log_n, q, psi)
    return list(data)


def direct_forward(field, a, psi):
    n = len(a)
    exponents = np.array([[((2 * k + 1) * i) % (2 * n) for i in range(n)] for k in range(n)])
    powers = field(psi) ** exponents
    return [int(v) for v in powers @ field(a)]


def direct_inverse(field, a_hat, psi):
    n = len(a_hat)
    psi_inv = field(psi) ** -1
    exponents = np.array([[((2 * k + 1) * i) % (2 * n) for k in range(n)] for i in range(n)])
    powers = psi_inv ** exponents
    return [int(v) for v in (powers @ field(a_hat)) / field(n)]


# transforms against galois
def check_transforms(model, chk, rng):
    # galois compiles every new field, so a few moduli serve every size
    primes = [model.frs_ntt_m_prime(8, 0), model.frs_ntt_m_prime(8, 3),
              model.frs_ntt_m_small_prime(8, 0), model.frs_ntt_m_small_prime(8, 2)]
    fields = {q: galois.GF(q) for q in primes}
    for log_n in range(1, 9):
        n = 1 << log_n
        for q in primes:
            field = fields[q]
            a = [rng.randrange(q) for _ in range(n)]

            # galois' own root: omega = alpha^((q-1)/N) and psi = alpha^((q-1)/2N)
            psi = int(field.primitive_element ** ((q - 1) // (2 * n)))
            weighted = field(a) * field(psi) ** np.arange(n)
            want = [int(v) for v in galois.ntt(weighted, size=n, modulus=q)]
            got = model_transform(model, a, log_n, q, psi, False)
            chk.expect(got == want, f"forward N={n} q={q} psi={psi} against galois.ntt")

            spectrum = [rng.randrange(q) for _ in range(n)]
            cyclic = galois.intt(field(spectrum), size=n, modulus=q)
            want = [int(v) for v in cyclic * (field(psi) ** -1) ** np.arange(n)]
            got = model_transform(model, spectrum, log_n, q, psi, True)
            chk.expect(got == want, f"inverse N={n} q={q} psi={psi} against galois.intt")

            # another root, by the formulas
            psi = model.frs_ntt_m_find_psi(q, log_n, rng.getrandbits(32))
            chk.expect(int(field(psi) ** n) == q - 1, f"psi^N = -1 for q={q} psi={psi}")
            if log_n <= 5:
                chk.expect(model_transform(model, a, log_n, q, psi, False)
                           == direct_forward(field, a, psi),
                           f"forward N={n} q={q} psi={psi} against the definition")
                chk.expect(model_transform(model, spectrum, log_n, q, psi, True)
                           == direct_inverse(field, spectrum, psi),
                           f"inverse N={n} q={q} psi={psi} against the definition")

            # round trips
            there = model_transform(model, a, log_n, q, psi, False)
            chk.expect(model_transform(model, there, log_n, q, psi, True) == a,
                       f"inverse of forward N={n} q={q}")
            back = model_transform(model, spectrum, log_n, q, psi, True)
            chk.expect(model_transform(model, back, log_n, q, psi, False) == spectrum,
                       f"forward of inverse N={n} q={q}")


# scratch image by the formulas of the pass-1 results, and pass 2 from it
def check_pass1(model, chk, rng):
    for log_n in range(2, 8):
        n = 1 << log_n
        n1 = 1 << ((log_n + 1) // 2)
        n2 = 1 << (log_n // 2)
        q = model.frs_ntt_m_prime(log_n, 1)
        field = galois.GF(q)
        psi = model.frs_ntt_m_find_psi(q, log_n, rng.getrandbits(32))
        p = field(psi)
        p_inv = p ** -1
        n_inv = field(n) ** -1
        for inverse in (0, 1):
            a = [rng.randrange(q) for _ in range(n)]
            scr = (U64 * n)()
            model.frs_ntt_m_pass1(limb_array(a), scr, inverse, log_n, q, psi)
            want = [0] * n
            out = [0] * n
            x = field(a)
            if not inverse:
                for k1 in range(n1):
                    for i2 in range(n2):
                        total = field(0)
                        for i1 in range(n1):
                            total += x[n2 * i1 + i2] * p ** ((n2 * (2 * k1 + 1) * i1) % (2 * n))
                        want[i2 * n1 + k1] = int(total * p ** (((2 * k1 + 1) * i2) % (2 * n)))
                c = field(want)
                for k1 in range(n1):
                    for k2 in range(n2):
                        total = field(0)
                        for i2 in range(n2):
                            total += c[i2 * n1 + k1] * p ** ((2 * n1 * k2 * i2) % (2 * n))
                        out[k1 + n1 * k2] = int(total)
                full = model_transform(model, a, log_n, q, psi, False)
            else:
                for k1 in range(n1):
                    for i2 in range(n2):
                        total = field(0)
                        for k2 in range(n2):
                            total += x[k1 + n1 * k2] * p_inv ** ((2 * n1 * k2 * i2) % (2 * n))
                        want[k1 * n2 + i2] = int(n_inv * p_inv ** (((2 * k1 + 1) * i2) % (2 * n))
                                                 * total)
                d = field(want)
                for i1 in range(n1):
                    for i2 in range(n2):
                        total = field(0)
                        for k1 in range(n1):
                            total += d[k1 * n2 + i2] * p_inv ** ((n2 * (2 * k1 + 1) * i1) % (2 * n))
                        out[n2 * i1 + i2] = int(total)
                full = model_transform(model, a, log_n, q, psi, True)
            direction = "inverse" if inverse else "forward"
            chk.expect(list(scr) == want, f"{direction} pass-1 image N={n} against the formulas")
            chk.expect(out == full, f"{direction} pass 2 of the pass-1 image N={n} equals the transform")


class Area:
    def __init__(self, src=0x10000, dst=0x90000, scr=0x110000, prm=0x120000):
        self.src, self.dst, self.scr, self.prm = src, dst, scr, prm


def new_job(model, inverse, log_n, l, area, log_n_max=17):
    job = model.frs_ntt_m_job_new(log_n_max)
    model.frs_ntt_m_job_set(job, inverse, log_n, l, 0x55, area.src, area.dst, area.scr, area.prm)
    return job


def result(model, job):
    return (model.frs_ntt_m_job_status(job), model.frs_ntt_m_job_limb(job),
            model.frs_ntt_m_job_phase(job), model.frs_ntt_m_job_check(job))


# a whole job at log N 10 against galois, its scratch image and a round trip
def check_jobs(model, chk):
    log_n, l = 10, 3
    n = 1 << log_n
    area = Area()
    model.frs_ntt_m_write_params(area.prm, l, log_n, 2, 5)
    model.frs_ntt_m_fill(area.src, area.prm, log_n, l, 1, 9)
    rd = model.frs_ntt_mem_rd64
    for inverse in (0, 1):
        job = new_job(model, inverse, log_n, l, area)
        chk.expect(model.frs_ntt_m_job_run(job, -1) == OK, f"job inverse={inverse} completes OK")
        for limb in range(l):
            q = rd(area.prm + 16 * limb)
            psi = rd(area.prm + 16 * limb + 8)
            field = galois.GF(q)
            a = [rd(area.src + 8 * (n * limb + k)) for k in range(n)]
            root = int(field.primitive_element ** ((q - 1) // (2 * n)))
            got = [model.frs_ntt_m_job_dst_word(job, limb, k) for k in range(n)]
            if not inverse:
                reference = model_transform(model, a, log_n, q, root, False)
                want = [int(v) for v in galois.ntt(field(a) * field(root) ** np.arange(n),
                                                   size=n, modulus=q)]
                chk.expect(reference == want, f"forward N=1024 limb {limb} against galois.ntt")
                chk.expect(got == model_transform(model, a, log_n, q, psi, False),
                           f"job forward limb {limb} equals the limb transform")
            else:
                want = [int(v) for v in galois.intt(field(a), size=n, modulus=q)
                        * (field(root) ** -1) ** np.arange(n)]
                chk.expect(model_transform(model, a, log_n, q, root, True) == want,
                           f"inverse N=1024 limb {limb} against galois.intt")
                chk.expect(got == model_transform(model, a, log_n, q, psi, True),
                           f"job inverse limb {limb} equals the limb transform")
            if limb == l - 1:
                scr = (U64 * n)()
                model.frs_ntt_m_pass1(limb_array(a), scr, inverse, log_n, q, psi)
                chk.expect([model.frs_ntt_m_job_scr_word(job, k) for k in range(n)] == list(scr),
                           f"job scratch image inverse={inverse} is pass 1 of limb L-1")

        # the model's image checks see a written destination and one wrong word
        for limb in range(l):
            for k in range(n):
                model.frs_ntt_mem_wr64(area.dst + 8 * (n * limb + k),
                                       model.frs_ntt_m_job_dst_word(job, limb, k))
        chk.expect(model.frs_ntt_m_job_check_dst(job, 0, l, 0) == 0, "destination check passes")
        model.frs_ntt_mem_wr64(area.dst + 8 * (n + 7), model.frs_ntt_m_job_dst_word(job, 1, 7) ^ 1)
        chk.expect(model.frs_ntt_m_job_check_dst(job, 0, l, 0) == 1, "destination check sees one word")
        model.frs_ntt_m_fill_marker(area.dst + 8 * n, 2 * n)
        chk.expect(model.frs_ntt_m_job_check_dst(job, 1, 1, 0) == 0, "partial check passes")
        chk.expect(model.frs_ntt_m_job_check_dst(job, 0, l, 0) == 2 * n,
                   "full check sees unwritten limbs")
        model.frs_ntt_m_job_free(job)

    # chained round trips, both ways
    for first in (0, 1):
        there = new_job(model, first, log_n, l, area)
        back = new_job(model, 1 - first, log_n, l, area)
        model.frs_ntt_m_job_run(there, -1)
        model.frs_ntt_m_job_run(back, there)
        same = all(model.frs_ntt_m_job_dst_word(back, limb, k) == rd(area.src + 8 * (n * limb + k))
                   for limb in range(l) for k in range(n))
        chk.expect(same, f"round trip starting with inverse={first} is the identity")
        model.frs_ntt_m_job_free(there)
        model.frs_ntt_m_job_free(back)


def check_bad_jobs(model, chk):
    log_n, l = 12, 4
    limb_bytes = 8 << log_n
    base = Area(src=0x100000, dst=0x200000, scr=0x300000, prm=0x400000)
    cases = [
        ("logN 9", dict(log_n=9), 1),
        ("logN above LOG_N_MAX", dict(log_n=14, log_n_max=13), 1),
        ("logN at LOG_N_MAX", dict(log_n=13, log_n_max=13), 0),
        ("L 0", dict(l=0), 1),
        ("L 65", dict(l=65), 1),
        ("L 64", dict(l=64, dst=0x800000, scr=0x1000000, prm=0x1100000), 0),
        ("src misaligned", dict(src=0x100800), 1),
        ("dst misaligned", dict(dst=0x200008), 1),
        ("scr misaligned", dict(scr=0x300100), 1),
        ("prm misaligned", dict(prm=0x400010), 1),
        ("prm 32-byte aligned", dict(prm=0x400020), 0),
        ("src ends above 2^40", dict(src=(1 << 40) - 4096), 1),
        ("dst ends at 2^40", dict(dst=(1 << 40) - l * limb_bytes), 0),
        ("dst ends above 2^40", dict(dst=(1 << 40) - l * limb_bytes + 4096), 1),
        ("scr ends above 2^40", dict(scr=(1 << 40) - 4096), 1),
        ("prm ends above 2^40", dict(prm=(1 << 40) - 32), 1),
        ("in place", dict(dst=0x100000), 0),
        ("dst one limb above src", dict(dst=0x100000 + limb_bytes), 1),
        ("dst below src overlapping", dict(dst=0x100000 - 4096), 1),
        ("dst right after src", dict(dst=0x100000 + l * limb_bytes), 0),
        ("scr in src", dict(scr=0x100000 + limb_bytes), 1),
        ("scr in dst", dict(scr=0x200000 + 3 * limb_bytes), 1),
        ("prm in src", dict(prm=0x100000 + 32), 1),
        ("prm in dst", dict(prm=0x200000 + l * limb_bytes - 32), 1),
        ("prm in scr", dict(prm=0x300000 + limb_bytes - 64), 1),
        ("prm right after scr", dict(prm=0x300000 + limb_bytes), 0),
        ("scr in place area", dict(dst=0x100000, scr=0x100000 + 4096), 1),
    ]
    for name, change, bad in cases:
        fields = dict(log_n=log_n, l=l, src=base.src, dst=base.dst, scr=base.scr, prm=base.prm,
                      log_n_max=17)
        fields.update(change)
        job = model.frs_ntt_m_job_new(fields["log_n_max"])
        model.frs_ntt_m_job_set(job, 0, fields["log_n"], fields["l"], 1, fields["src"],
                                fields["dst"], fields["scr"], fields["prm"])
        chk.expect(model.frs_ntt_m_job_validate(job) == bad, f"validation of '{name}' is {bad}")
        model.frs_ntt_m_job_free(job)


def check_params(model, chk):
    log_n, l = 10, 4
    n = 1 << log_n
    area = Area()
    q_good = model.frs_ntt_m_prime(log_n, 0)
    psi_good = model.frs_ntt_m_find_psi(q_good, log_n, 3)
    q_other = model.frs_ntt_m_prime(log_n, 1)
    psi_other = model.frs_ntt_m_find_psi(q_other, log_n, 4)
    not_order = model.frs_ntt_m_powmod(psi_good, 2, q_good)
    cases = [
        ("q 2", 2, 1, 1),
        ("q 0", 0, 1, 1),
        ("q 2^36", 1 << 36, 3, 1),
        ("q 2^36 + 2N + 1", (1 << 36) + 2 * n + 1, 3, 1),
        ("q with bit 63", (1 << 63) | q_good, psi_good, 1),
        ("q even", q_good + 1, psi_good, 2),
        ("q 1 mod N only", q_good + n, psi_good, 3),
        ("q 3", 3, 2, 3),
        ("psi 0", q_good, 0, 4),
        ("psi 1", q_good, 1, 4),
        ("psi q", q_good, q_good, 4),
        ("psi with bit 40", q_good, psi_good | (1 << 40), 4),
        ("psi of order 2N/2", q_good, not_order, 5),
        ("psi of another q", q_good, psi_other if psi_other < q_good else 2, 5),
        ("psi -1", q_good, q_good - 1, 5),
    ]
    for name, q, psi, check in cases:
        for limb in (0, l - 1):
            model.frs_ntt_m_write_params(area.prm, l, log_n, 0, 1)
            model.frs_ntt_mem_wr64(area.prm + 16 * limb, q)
            model.frs_ntt_mem_wr64(area.prm + 16 * limb + 8, psi)
            if limb == l - 1:
                # a later check of an earlier limb is not the lowest limb
                model.frs_ntt_mem_wr64(area.prm + 8, 1)
                want = (PARAM, 0, 0, 4)
            else:
                want = (PARAM, limb, 0, check)
            job = new_job(model, 0, log_n, l, area)
            model.frs_ntt_m_job_run(job, -1)
            chk.expect(result(model, job) == want, f"'{name}' at limb {limb}: {result(model, job)}")
            model.frs_ntt_m_job_free(job)
        model.frs_ntt_m_write_params(area.prm, l, log_n, 0, 1)
        model.frs_ntt_mem_wr64(area.prm + 16 * (l - 1), q)
        model.frs_ntt_mem_wr64(area.prm + 16 * (l - 1) + 8, psi)
        job = new_job(model, 1, log_n, l, area)
        model.frs_ntt_m_job_run(job, -1)
        chk.expect(result(model, job) == (PARAM, l - 1, 0, check),
                   f"'{name}' at limb L-1 alone: {result(model, job)}")
        model.frs_ntt_m_job_free(job)

    # a composite q that passes is transformed
    psi = ctypes.c_uint64()
    q = model.frs_ntt_m_composite(log_n, ctypes.byref(psi))
    chk.expect(q != 0 and not model.frs_ntt_m_is_prime(q), f"composite q {q}")
    model.frs_ntt_mem_wr64(area.prm, q)
    model.frs_ntt_mem_wr64(area.prm + 8, psi.value)
    model.frs_ntt_m_fill(area.src, area.prm, log_n, 1, 0, 2)
    job = new_job(model, 0, log_n, 1, area)
    chk.expect(model.frs_ntt_m_job_run(job, -1) == OK, "composite q passes the checks")
    a = [model.frs_ntt_mem_rd64(area.src + 8 * k) for k in range(n)]
    want = [0] * n
    for k in range(n):
        total = 0
        for i in range(n):
            total += a[i] * pow(psi.value, (2 * k + 1) * i, q)
        want[k] = total % q
    chk.expect([model.frs_ntt_m_job_dst_word(job, 0, k) for k in range(n)] == want,
               "composite q forward against the definition")
    model.frs_ntt_m_job_free(job)


def check_input_range(model, chk):
    log_n, l = 10, 3
    n = 1 << log_n
    area = Area()
    rd, wr = model.frs_ntt_mem_rd64, model.frs_ntt_mem_wr64
    for limb in range(l):
        for value_kind in ("q", "bit 36", "bit 63"):
            model.frs_ntt_m_write_params(area.prm, l, log_n, 2, 3)
            model.frs_ntt_m_fill(area.src, area.prm, log_n, l, 0, 4)
            q = rd(area.prm + 16 * limb)
            word = area.src + 8 * (n * limb + n - 1 - limb)
            value = {"q": q, "bit 36": (1 << 36) | 5, "bit 63": 1 << 63}[value_kind]
            wr(word, value)
            if limb < l - 1:
                wr(area.src + 8 * (n * (limb + 1)), 1 << 40)
            job = new_job(model, limb & 1, log_n, l, area)
            model.frs_ntt_m_job_run(job, -1)
            chk.expect(result(model, job) == (INPUT_RANGE, limb, 1, 0),
                       f"source word {value_kind} in limb {limb}: {result(model, job)}")
            model.frs_ntt_m_job_free(job)

    # scratch words, and pass 1 of a limb before pass 2 of the same limb
    model.frs_ntt_m_write_params(area.prm, l, log_n, 0, 3)
    model.frs_ntt_m_fill(area.src, area.prm, log_n, l, 0, 4)
    for limb in range(l):
        job = new_job(model, 0, log_n, l, area)
        model.frs_ntt_m_job_corrupt_scratch(job, limb, 17, rd(area.prm + 16 * limb))
        if limb < l - 1:
            model.frs_ntt_m_job_corrupt_scratch(job, limb + 1, 3, 1 << 36)
        model.frs_ntt_m_job_run(job, -1)
        chk.expect(result(model, job) == (INPUT_RANGE, limb, 2, 0),
                   f"scratch word in limb {limb}: {result(model, job)}")
        model.frs_ntt_m_job_free(job)
    job = new_job(model, 1, log_n, l, area)
    model.frs_ntt_m_job_corrupt_scratch(job, 1, 3, 1 << 36)
    wr(area.src + 8 * (n + 5), 1 << 36)
    model.frs_ntt_m_job_run(job, -1)
    chk.expect(result(model, job) == (INPUT_RANGE, 1, 1, 0), "source before scratch of a limb")
    model.frs_ntt_m_job_free(job)


def main():
    rng = random.Random(20261)
    chk = Checker()
    with tempfile.TemporaryDirectory() as work:
        try:
            model = build_model(work)
        except (subprocess.CalledProcessError, OSError) as error:
            print(f"crosscheck: model build failed: {error}")
            print("0 passed, 1 failed")
            return 1
        check_transforms(model, chk, rng)
        check_pass1(model, chk, rng)
        check_jobs(model, chk)
        check_bad_jobs(model, chk)
        check_params(model, chk)
        check_input_range(model, chk)
    print(f"{chk.passed} passed, {chk.failed} failed")
    return 0 if chk.failed == 0 and chk.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
