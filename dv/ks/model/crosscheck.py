#!/usr/bin/env python3
"""Cross-check of the key-switching reference model against galois and against
the meaning of a key switch, at small sizes."""

import ctypes
import os
import random
import subprocess
import sys
import tempfile
import time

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
PINT = ctypes.POINTER(INT)

# flat memory for the job model, addresses below MEM_BYTES
MEMORY_GLUE = r"""
#include <stdint.h>
#include <stdlib.h>
#define MEM_WORDS (1u << 24)
static uint64_t *memory;
static uint64_t *words(void)
{
  if (!memory)
    memory = (uint64_t *)calloc(MEM_WORDS, sizeof(uint64_t));
  return memory;
}
uint64_t frs_ks_mem_rd64(uint64_t addr) { return words()[(addr >> 3) % MEM_WORDS]; }
void frs_ks_mem_wr64(uint64_t addr, uint64_t value) { words()[(addr >> 3) % MEM_WORDS] = value; }
"""
MEM_BYTES = 8 << 24

OK, BAD_JOB, PARAM, INPUT_RANGE = 0, 1, 2, 3
AREA_PARAM, AREA_INPUT, AREA_KEY, AREA_SCRATCH, AREA_OUTPUT = range(5)
SCR_Y, SCR_EP, SCR_EQ, SCR_W, SCR_Z = range(5)
Q_RANGE, Q_EVEN, Q_MOD, PSI_RANGE, PSI_ORDER, DISTINCT, INVERSE = range(1, 8)
TOP = 1 << 40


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
    lib = os.path.join(work, "libfrsksmodel.so")
    subprocess.run(["gcc", "-shared", "-fPIC", "-O2", "-Wall", "-Wextra", "-Werror",
                    os.path.join(HERE, "frs_ks_model.c"), glue, "-o", lib], check=True)
    model = ctypes.CDLL(lib)
    signatures = {
        "frs_ks_mem_rd64": (U64, [U64]),
        "frs_ks_mem_wr64": (None, [U64, U64]),
        "frs_ks_m_powmod": (U64, [U64, U64, U64]),
        "frs_ks_m_is_prime": (INT, [U64]),
        "frs_ks_m_prime": (U64, [INT, INT]),
        "frs_ks_m_small_prime": (U64, [INT, INT]),
        "frs_ks_m_find_psi": (U64, [U64, INT, U64]),
        "frs_ks_m_composite": (U64, [INT, INT, P64]),
        "frs_ks_m_brv": (U64, [U64, INT]),
        "frs_ks_m_ntt": (None, [P64, INT, U64, U64]),
        "frs_ks_m_intt": (None, [P64, INT, U64, U64]),
        "frs_ks_m_ntt_direct": (None, [P64, P64, INT, U64, U64]),
        "frs_ks_m_dnum": (INT, [INT, INT]),
        "frs_ks_m_area_bytes": (U64, [INT, INT, INT, INT, INT, INT]),
        "frs_ks_m_scr_limbs": (INT, [INT, INT, INT]),
        "frs_ks_m_scr_kind": (INT, [INT, INT, INT, INT, PINT, PINT]),
        "frs_ks_m_scr_limb": (INT, [INT, INT, INT, INT, INT, INT]),
        "frs_ks_m_mem_write": (None, [U64, P64, U64]),
        "frs_ks_m_mem_read": (None, [U64, P64, U64]),
        "frs_ks_m_marker": (U64, [U64]),
        "frs_ks_m_fill_marker": (None, [U64, U64]),
        "frs_ks_m_write_params": (None, [U64, INT, INT, INT, INT, INT]),
        "frs_ks_m_fill_input": (None, [U64, U64, INT, INT, INT, INT]),
        "frs_ks_m_fill_key": (None, [U64, U64, INT, INT, INT, INT, INT, INT, INT]),
        "frs_ks_m_job_new": (INT, [INT, INT, INT]),
        "frs_ks_m_job_free": (None, [INT]),
        "frs_ks_m_job_set": (None, [INT, INT, INT, INT, INT, INT, INT, U64, U64, U64, U64, U64]),
        "frs_ks_m_job_validate": (INT, [INT]),
        "frs_ks_m_job_corrupt_scratch": (None, [INT, INT, INT, U64]),
        "frs_ks_m_job_run": (INT, [INT, INT, INT]),
        "frs_ks_m_job_status": (INT, [INT]),
        "frs_ks_m_job_limb": (INT, [INT]),
        "frs_ks_m_job_step": (INT, [INT]),
        "frs_ks_m_job_check": (INT, [INT]),
        "frs_ks_m_job_area": (INT, [INT]),
        "frs_ks_m_job_out_word": (U64, [INT, INT, INT]),
        "frs_ks_m_job_scr_word": (U64, [INT, INT, INT]),
        "frs_ks_m_job_check_out": (INT, [INT, INT, INT]),
        "frs_ks_m_job_check_scr": (INT, [INT, INT, INT]),
    }
    for name, (result, args) in signatures.items():
        function = getattr(model, name)
        function.restype = result
        function.argtypes = args
    return model


def limb_array(values):
    return (U64 * len(values))(*values)


def brv(k, bits):
    return int(format(k, f"0{bits}b")[::-1], 2) if bits else 0


# galois transforms in the NTT-domain word order: word k = X_brv(k) of the
# cyclic transform of the psi-weighted sequence, with galois' own root psi^2
class Limb:
    fields = {}
    cache = {}

    def __new__(cls, q, log_n):
        if (q, log_n) not in cls.cache:
            limb = super().__new__(cls)
            limb.setup(q, log_n)
            cls.cache[(q, log_n)] = limb
        return cls.cache[(q, log_n)]

    def setup(self, q, log_n):
        self.q = q
        self.log_n = log_n
        self.n = 1 << log_n
        if q not in Limb.fields:
            Limb.fields[q] = galois.GF(q)
        self.field = Limb.fields[q]
        self.psi = int(self.field.primitive_element ** ((q - 1) // (2 * self.n)))
        self.order = [brv(k, log_n) for k in range(self.n)]
        powers = self.field(self.psi) ** np.arange(self.n)
        self.weights = powers
        self.unweights = powers ** -1

    def ntt(self, a):
        x = self.field([v % self.q for v in a]) * self.weights
        spectrum = galois.ntt(x, size=self.n, modulus=self.q)
        return [int(spectrum[m]) for m in self.order]

    def intt(self, a_hat):
        spectrum = [0] * self.n
        for k, m in enumerate(self.order):
            spectrum[m] = a_hat[k]
        x = galois.intt(self.field(spectrum), size=self.n, modulus=self.q)
        return [int(v) for v in x * self.unweights]


def check_transforms(model, chk, rng):
    # moduli above 2^32 only, because galois compiles its arithmetic for smaller ones
    low = (1 << 32) + 1
    while not model.frs_ks_m_is_prime(low):
        low += 1 << 9
    primes = [model.frs_ks_m_prime(8, 0), model.frs_ks_m_prime(8, 5), model.frs_ks_m_prime(10, 7),
              low]
    for log_n in range(1, 9):
        n = 1 << log_n
        for q in primes:
            limb = Limb(q, log_n)
            a = [rng.randrange(q) for _ in range(n)]
            data = limb_array(a)
            model.frs_ks_m_ntt(data, log_n, q, limb.psi)
            forward = list(data)
            chk.expect(forward == limb.ntt(a), f"forward N={n} q={q} against galois.ntt")
            model.frs_ks_m_intt(data, log_n, q, limb.psi)
            chk.expect(list(data) == a, f"inverse of forward N={n} q={q}")
            spectrum = [rng.randrange(q) for _ in range(n)]
            data = limb_array(spectrum)
            model.frs_ks_m_intt(data, log_n, q, limb.psi)
            chk.expect(list(data) == limb.intt(spectrum), f"inverse N={n} q={q} against galois.intt")

    # the defining sum at the smallest job size, with a root that is not galois'
    log_n = 10
    q = model.frs_ks_m_prime(log_n, 2)
    psi = model.frs_ks_m_find_psi(q, log_n, 77)
    a = [rng.randrange(q) for _ in range(1 << log_n)]
    data = limb_array(a)
    direct = limb_array([0] * (1 << log_n))
    model.frs_ks_m_ntt_direct(data, direct, log_n, q, psi)
    model.frs_ks_m_ntt(data, log_n, q, psi)
    chk.expect(list(data) == list(direct), "radix-2 forward against the defining sum at N=1024")
    chk.expect(model.frs_ks_m_powmod(psi, 1 << log_n, q) == q - 1, "psi^N = -1 of find_psi")


def geometry(l, k, alpha):
    dnum = -(-l // alpha)
    m = l + k - alpha
    names = {}
    for i in range(l):
        names[i] = (SCR_Y, i // alpha, i)
    for j in range(dnum):
        lo, cnt = j * alpha, min(alpha, l - j * alpha)
        for kk in range(k):
            names[l + j * m + kk] = (SCR_EP, j, kk)
        for t in range(l):
            if lo <= t < lo + cnt:
                continue
            names[l + j * m + k + (t if t < lo else t - cnt)] = (SCR_EQ, j, t)
    base = dnum * (l + k)
    for c in range(2):
        for kk in range(k):
            names[base + c * k + kk] = (SCR_W, c, kk)
        for i in range(l):
            names[base + 2 * k + c * l + i] = (SCR_Z, c, i)
    return dnum, names


def check_geometry(model, chk, _rng):
    for l in range(1, 25):
        for k in range(1, 9):
            for alpha in range(1, k + 1):
                dnum, names = geometry(l, k, alpha)
                total = dnum * (l + k) + 2 * k + 2 * l
                ok = sorted(names) == list(range(total))
                ok = ok and model.frs_ks_m_scr_limbs(l, k, alpha) == total
                for limb, (kind, part, target) in names.items():
                    digit, tgt = INT(), INT()
                    got = model.frs_ks_m_scr_kind(l, k, alpha, limb, ctypes.byref(digit),
                                                   ctypes.byref(tgt))
                    ok = ok and (got, digit.value, tgt.value) == (kind, part, target)
                    ok = ok and model.frs_ks_m_scr_limb(l, k, alpha, kind, part, target) == limb
                n = 1 << 10
                kl = min(24, l + 2)
                ok = ok and model.frs_ks_m_area_bytes(10, l, kl, k, alpha, AREA_SCRATCH) == 8 * n * total
                ok = ok and model.frs_ks_m_area_bytes(10, l, kl, k, alpha, AREA_KEY) == \
                    16 * n * dnum * (kl + k)
                chk.expect(ok, f"scratch and key geometry at L={l} K={k} alpha={alpha}")


class Job:
    """A job laid out in the flat memory, with its parameters written."""

    def __init__(self, model, log_n, l, kl, k, alpha, qs, ps, base=0x100000):
        self.model = model
        self.log_n, self.l, self.kl, self.k, self.alpha = log_n, l, kl, k, alpha
        self.n = 1 << log_n
        self.dnum = -(-l // alpha)
        self.prm = base
        addr = base + 0x1000
        self.areas = {}
        for area in (AREA_INPUT, AREA_KEY, AREA_SCRATCH, AREA_OUTPUT):
            size = model.frs_ks_m_area_bytes(log_n, l, kl, k, alpha, area)
            self.areas[area] = addr
            addr += (size + 0x1FFF) & ~0xFFF
        self.end = addr
        assert addr < MEM_BYTES
        self.q = list(qs)
        self.p = list(ps)
        self.limbs = [Limb(q, log_n) for q in self.q[:l]] + [Limb(p, log_n) for p in self.p]
        for e, q in enumerate(self.q + self.p):
            psi = Limb(q, log_n).psi
            model.frs_ks_mem_wr64(self.prm + 16 * e, q)
            model.frs_ks_mem_wr64(self.prm + 16 * e + 8, psi)
        self.handle = model.frs_ks_m_job_new(16, 24, 8)
        model.frs_ks_m_job_set(self.handle, log_n, l, kl, k, alpha, 0x1234,
                               self.areas[AREA_INPUT], self.areas[AREA_KEY], self.prm,
                               self.areas[AREA_SCRATCH], self.areas[AREA_OUTPUT])

    def write_limb(self, area, limb, values):
        self.model.frs_ks_m_mem_write(self.areas[area] + 8 * self.n * limb, limb_array(values),
                                      self.n)

    def read_limb(self, area, limb):
        data = limb_array([0] * self.n)
        self.model.frs_ks_m_mem_read(self.areas[area] + 8 * self.n * limb, data, self.n)
        return list(data)

    def key_limb(self, j, c, t):
        offset = t if t < self.l else self.kl + (t - self.l)
        return (2 * j + c) * (self.kl + self.k) + offset

    def free(self):
        self.model.frs_ks_m_job_free(self.handle)


def product(values):
    result = 1
    for v in values:
        result *= v
    return result


def crt(residues, moduli):
    total = product(moduli)
    value = 0
    for r, m in zip(residues, moduli):
        part = total // m
        value += r * part * pow(part, -1, m)
    return value % total


# The job in Python from the specification's formulas, with the conversions as
# exact integer sums and galois for every transform. The result is indexed as
# the scratch area and the output.
def reference(job, d, key):
    l, k, alpha, n = job.l, job.k, job.alpha, job.n
    mods = job.q[:l] + job.p
    dnum, names = geometry(l, k, alpha)
    scratch = {}
    p_total = product(job.p)
    y = {}
    raised = {}
    for j in range(dnum):
        lo, cnt = j * alpha, min(alpha, l - j * alpha)
        digit = list(range(lo, lo + cnt))
        d_j = product(mods[i] for i in digit)
        for i in digit:
            hat = d_j // mods[i]
            coef = job.limbs[i].intt(d[i])
            y[i] = [v * pow(hat, -1, mods[i]) % mods[i] for v in coef]
        # X = sum of y_i D-hat_i as integers, then reduced by each target
        big = [sum(y[i][w] * (d_j // mods[i]) for i in digit) for w in range(n)]
        for t in range(l + k):
            if t in digit:
                raised[(j, t)] = d[t]
            else:
                e = [v % mods[t] for v in big]
                raised[(j, t)] = job.limbs[t].ntt(e)
                scratch[("E", j, t)] = e
    acc = {}
    for t in range(l + k):
        for c in range(2):
            acc[(c, t)] = [sum(raised[(j, t)][w] * key[(j, c, t)][w] for j in range(dnum)) % mods[t]
                           for w in range(n)]
    w_limbs = {}
    for c in range(2):
        for kk in range(k):
            p = job.p[kk]
            hat = p_total // p
            coef = job.limbs[l + kk].intt(acc[(c, l + kk)])
            w_limbs[(c, kk)] = [v * pow(hat, -1, p) % p for v in coef]
    z = {}
    out = {}
    for c in range(2):
        big = [sum(w_limbs[(c, kk)][w] * (p_total // job.p[kk]) for kk in range(k))
               for w in range(n)]
        for i in range(l):
            q = mods[i]
            z[(c, i)] = [v % q for v in big]
            spectrum = job.limbs[i].ntt(z[(c, i)])
            p_inv = pow(p_total, -1, q)
            out[(c, i)] = [(a - b) * p_inv % q for a, b in zip(acc[(c, i)], spectrum)]
    image = {}
    for limb, (kind, part, target) in names.items():
        if kind == SCR_Y:
            image[limb] = y[target]
        elif kind == SCR_EP:
            image[limb] = scratch[("E", part, l + target)]
        elif kind == SCR_EQ:
            image[limb] = scratch[("E", part, target)]
        elif kind == SCR_W:
            image[limb] = w_limbs[(part, target)]
        else:
            image[limb] = z[(part, target)]
    return image, out


def random_inputs(job, rng, pattern="random"):
    """d and every key limb that the job reads, filled by the model and read back."""
    seed = rng.randrange(1 << 30)
    code = 1 if pattern == "minus_one" else 0
    job.model.frs_ks_m_fill_input(job.areas[AREA_INPUT], job.prm, job.log_n, job.l, code, seed)
    job.model.frs_ks_m_fill_key(job.areas[AREA_KEY], job.prm, job.log_n, job.l, job.kl, job.k,
                                job.alpha, code, seed + 1)
    d = {i: job.read_limb(AREA_INPUT, i) for i in range(job.l)}
    key = {(j, c, t): job.read_limb(AREA_KEY, job.key_limb(j, c, t))
           for j in range(job.dnum) for c in range(2) for t in range(job.l + job.k)}
    return d, key


def distinct_primes(model, log_n, count, start=0, small=False):
    pick = model.frs_ks_m_small_prime if small else model.frs_ks_m_prime
    return [pick(log_n, start + e) for e in range(count)]


# model images against the Python reference, every scratch limb and the output
def check_images(model, chk, rng):
    log_n = 10
    shapes = [(3, 3, 2, 2), (1, 1, 1, 1), (4, 4, 2, 1), (2, 2, 3, 3), (5, 6, 2, 2)]
    for l, kl, k, alpha in shapes:
        primes = distinct_primes(model, log_n, kl + k, start=3)
        job = Job(model, log_n, l, kl, k, alpha, primes[:kl], primes[kl:])
        for pattern in ("random", "minus_one") if alpha == 1 else ("random",):
            d, key = random_inputs(job, rng, pattern)
            status = model.frs_ks_m_job_run(job.handle, -1, 0)
            what = f"L={l} KL={kl} K={k} alpha={alpha} {pattern}"
            chk.expect(status == OK, f"{what}: status {status}")
            image, out = reference(job, d, key)
            bad_scr = [limb for limb, words in image.items()
                       if [model.frs_ks_m_job_scr_word(job.handle, limb, w) for w in range(job.n)]
                       != words]
            chk.expect(not bad_scr, f"{what}: scratch limbs {bad_scr} differ from galois and CRT")
            bad_out = [(c, i) for (c, i), words in out.items()
                       if [model.frs_ks_m_job_out_word(job.handle, c * l + i, w)
                           for w in range(job.n)] != words]
            chk.expect(not bad_out, f"{what}: output limbs {bad_out} differ from galois and CRT")

            # the model's own comparison of memory, which the testbench uses
            for (c, i), words in out.items():
                job.write_limb(AREA_OUTPUT, c * l + i, words)
            for limb, words in image.items():
                job.write_limb(AREA_SCRATCH, limb, words)
            chk.expect(model.frs_ks_m_job_check_out(job.handle, 0, 0) == 0 and
                       model.frs_ks_m_job_check_scr(job.handle, 0, 0) == 0,
                       f"{what}: memory comparison of a right image")
            words = job.read_limb(AREA_OUTPUT, 2 * l - 1)
            words[5] ^= 1
            job.write_limb(AREA_OUTPUT, 2 * l - 1, words)
            last = max(image)
            words = job.read_limb(AREA_SCRATCH, last)
            words[7] = (words[7] + 1) % 3
            job.write_limb(AREA_SCRATCH, last, words)
            chk.expect(model.frs_ks_m_job_check_out(job.handle, 0, 0) == 1 and
                       model.frs_ks_m_job_check_scr(job.handle, 0, 0) == 1,
                       f"{what}: memory comparison finds one wrong word in each image")
        job.free()


# Switching key for s' under s over Q u P: key_(j,0) = -a_j s + e_j + g_j s',
# key_(j,1) = a_j, with g_j = P (Q/D_j) [(Q/D_j)^-1 mod D_j] over the key's KL
# limbs, all in the NTT domain.
def check_meaning(model, chk, rng):
    log_n = 10
    n = 1 << log_n
    error_bound = 8
    shapes = [(1, 1, 1, 1), (3, 3, 2, 1), (4, 6, 2, 2), (2, 2, 3, 3), (5, 5, 3, 2)]
    for l, kl, k, alpha in shapes:
        # small Q primes and large P primes, so that P exceeds every digit
        qs = [model.frs_ks_m_prime(log_n, 40 + e) for e in range(kl)]
        ps = distinct_primes(model, log_n, k, start=0)
        job = Job(model, log_n, l, kl, k, alpha, qs, ps)
        key_limbs = [Limb(q, log_n) for q in qs] + [Limb(p, log_n) for p in ps]
        s = [rng.randrange(3) - 1 for _ in range(n)]
        s2 = [rng.randrange(3) - 1 for _ in range(n)]
        q_top = product(qs)
        p_total = product(ps)
        digits = [list(range(j * alpha, min((j + 1) * alpha, kl))) for j in range(-(-kl // alpha))]

        def spectrum(limb, poly):
            return limb.ntt([v % limb.q for v in poly])

        s_hat = [spectrum(limb, s) for limb in key_limbs]
        s2_hat = [spectrum(limb, s2) for limb in key_limbs]
        for j in range(job.dnum):
            d_j = product(qs[i] for i in digits[j])
            gadget = p_total * (q_top // d_j) * pow(q_top // d_j, -1, d_j)
            e = [rng.randrange(2 * error_bound + 1) - error_bound for _ in range(n)]
            for t, limb in enumerate(key_limbs):
                m = limb.q
                a = [rng.randrange(m) for _ in range(n)]
                e_hat = spectrum(limb, e)
                g = gadget % m
                b = [(-a[w] * s_hat[t][w] + e_hat[w] + g * s2_hat[t][w]) % m for w in range(n)]
                number = (2 * j) * (kl + k) + t
                job.model.frs_ks_m_mem_write(job.areas[AREA_KEY] + 8 * n * number,
                                             limb_array(b), n)
                job.model.frs_ks_m_mem_write(job.areas[AREA_KEY] + 8 * n * (number + kl + k),
                                             limb_array(a), n)
        d = {}
        for i in range(l):
            d[i] = [rng.randrange(qs[i]) for _ in range(n)]
            job.write_limb(AREA_INPUT, i, d[i])
        status = model.frs_ks_m_job_run(job.handle, -1, 0)
        what = f"meaning L={l} KL={kl} K={k} alpha={alpha}"
        chk.expect(status == OK, f"{what}: status {status}")
        u = {(c, i): [model.frs_ks_m_job_out_word(job.handle, c * l + i, w) for w in range(n)]
             for c in range(2) for i in range(l)}

        def noise(u0_first_word_offset=0):
            limbs = []
            for i in range(l):
                q = qs[i]
                u0 = list(u[(0, i)])
                if i == 0:
                    u0[0] = (u0[0] + u0_first_word_offset) % q
                v = [(u0[w] + u[(1, i)][w] * s_hat[i][w] - d[i][w] * s2_hat[i][w]) % q
                     for w in range(n)]
                limbs.append(key_limbs[i].intt(v))
            q_level = product(qs[:l])
            worst = 0
            for w in range(n):
                value = crt([limbs[i][w] for i in range(l)], qs[:l])
                if value > q_level // 2:
                    value -= q_level
                worst = max(worst, abs(value))
            return worst, q_level

        digit_sum = sum(len([i for i in dg if i < l]) * product(qs[i] for i in dg if i < l)
                        for dg in digits[:job.dnum])
        bound = n * error_bound * digit_sum // p_total + (n + 1) * (k + 1)
        worst, q_level = noise()
        chk.expect(bound * (1 << 12) < q_level, f"{what}: bound 2^{bound.bit_length()} is not "
                   f"small against Q of 2^{q_level.bit_length()}")
        chk.expect(worst <= bound, f"{what}: |u0 + u1 s - d s'| = 2^{worst.bit_length()} above "
                   f"the bound 2^{bound.bit_length()}")
        print(f"{what}: noise 2^{worst.bit_length()}, bound 2^{bound.bit_length()}, "
              f"Q 2^{q_level.bit_length()}")
        worst, _ = noise(1)
        chk.expect(worst > bound, f"{what}: the check passes an output with one word changed")
        job.free()


def check_validation(model, chk, rng):
    log_n_max, l_max, k_max = 13, 6, 3

    def python_rule(log_n, l, kl, k, alpha, base):
        if not 10 <= log_n <= log_n_max:
            return 1
        if l < 1 or kl < l or kl > l_max:
            return 1
        if k < 1 or k > k_max or alpha < 1 or alpha > k:
            return 1
        if any(base[a] % 4096 for a in (AREA_INPUT, AREA_KEY, AREA_SCRATCH, AREA_OUTPUT)):
            return 1
        if base[AREA_PARAM] % 32:
            return 1
        n = 1 << log_n
        dnum = -(-l // alpha)
        size = {AREA_PARAM: 16 * (kl + k), AREA_INPUT: 8 * n * l,
                AREA_KEY: 16 * n * dnum * (kl + k),
                AREA_SCRATCH: 8 * n * (dnum * (l + k) + 2 * k + 2 * l), AREA_OUTPUT: 16 * n * l}
        if any(base[a] + size[a] > TOP for a in range(5)):
            return 1
        for a in range(5):
            for b in range(a + 1, 5):
                if base[a] < base[b] + size[b] and base[b] < base[a] + size[a]:
                    return 1
        return 0

    def model_rule(log_n, l, kl, k, alpha, base):
        job = model.frs_ks_m_job_new(log_n_max, l_max, k_max)
        model.frs_ks_m_job_set(job, log_n, l, kl, k, alpha, 1, base[AREA_INPUT], base[AREA_KEY],
                               base[AREA_PARAM], base[AREA_SCRATCH], base[AREA_OUTPUT])
        result = model.frs_ks_m_job_validate(job)
        model.frs_ks_m_job_free(job)
        return result

    def layout(log_n, l, kl, k, alpha, start):
        n = 1 << log_n
        dnum = max(1, -(-l // max(alpha, 1)))
        size = [16 * (kl + k), 8 * n * l, 16 * n * dnum * (kl + k),
                8 * n * (dnum * (l + k) + 2 * k + 2 * l), 16 * n * l]
        base = [0] * 5
        addr = start
        for a in (1, 2, 3, 4, 0):
            base[a] = addr
            addr += (size[a] + 4095) // 4096 * 4096
        return base, size

    cases = 0
    agree = 0
    good = (11, 3, 4, 2, 2)
    base, size = layout(*good, 0x10000000)
    trials = [(good, base)]
    # each range rule at both edges
    for field, values in ((0, (9, 10, 13, 14)), (1, (0, 1, 4, 5)), (2, (2, 3, 6, 7)),
                          (3, (0, 1, 3, 4)), (4, (0, 1, 2, 3))):
        for v in values:
            shape = list(good)
            shape[field] = v
            trials.append((tuple(shape), layout(*shape, 0x10000000)[0]))
    # alignment of every base
    for a in range(5):
        for offset in (8, 16, 32, 2048):
            moved = list(base)
            moved[a] += offset
            trials.append((good, moved))
    # each area ending at 2^40 and one step past it, and wrapping
    for a in range(5):
        for past in (0, 4096, 32 if a == 0 else 4096 * 3):
            moved = list(base)
            moved[a] = TOP - size[a] + past
            moved[a] -= moved[a] % (32 if a == 0 else 4096)
            trials.append((good, moved))
        moved = list(base)
        moved[a] = TOP - 4096
        trials.append((good, moved))
    # every pair overlapping by one word at either end
    for a in range(5):
        for b in range(5):
            if a == b:
                continue
            moved = list(base)
            moved[a] = base[b] + size[b] - 8
            moved[a] -= moved[a] % (32 if a == 0 else 4096)
            trials.append((good, moved))
            moved = list(base)
            moved[b] = base[a] + size[a]
            if b != 0:
                moved[b] = (moved[b] + 4095) // 4096 * 4096
            trials.append((good, moved))
    for _ in range(400):
        shape = (rng.randrange(9, 15), rng.randrange(0, 8), rng.randrange(0, 8),
                 rng.randrange(0, 5), rng.randrange(0, 5))
        start = rng.choice([0x1000, TOP - (1 << 26), rng.randrange(TOP >> 12) << 12])
        moved = layout(*shape, start)[0]
        if rng.random() < 0.3:
            moved[rng.randrange(5)] = rng.randrange(TOP) & ~0x1F
        trials.append((shape, moved))
    for shape, moved in trials:
        cases += 1
        want = python_rule(*shape, moved)
        got = model_rule(*shape, moved)
        if want == got:
            agree += 1
        else:
            print(f"  validation of {shape} at {[hex(b) for b in moved]}: model {got}, rules {want}")
    chk.expect(agree == cases, f"descriptor rules: {agree} of {cases} descriptors agree")
    chk.expect(model_rule(*good, base) == 0, "a good descriptor passes")


def check_params(model, chk, rng):
    log_n = 10
    l, kl, k, alpha = 3, 4, 2, 2
    primes = distinct_primes(model, log_n, kl + k, start=2)
    composite_psi = U64()
    composite = model.frs_ks_m_composite(log_n, 0, ctypes.byref(composite_psi))
    chk.expect(composite != 0 and not model.frs_ks_m_is_prime(composite) and
               composite % (2 << log_n) == 1 and
               model.frs_ks_m_powmod(composite_psi.value, 1 << log_n, composite) == composite - 1,
               "a composite modulus that passes the per-entry checks")

    def run(changes, psi_changes=None):
        job = Job(model, log_n, l, kl, k, alpha, primes[:kl], primes[kl:])
        for entry, q in changes.items():
            model.frs_ks_mem_wr64(job.prm + 16 * entry, q)
        for entry, psi in (psi_changes or {}).items():
            model.frs_ks_mem_wr64(job.prm + 16 * entry + 8, psi)
        random_inputs(job, rng)
        model.frs_ks_m_job_run(job.handle, -1, 0)
        result = (model.frs_ks_m_job_status(job.handle), model.frs_ks_m_job_limb(job.handle),
                  model.frs_ks_m_job_check(job.handle), model.frs_ks_m_job_step(job.handle),
                  model.frs_ks_m_job_area(job.handle))
        job.free()
        return result

    p0 = kl
    q1 = primes[1]
    cases = [
        ("q even", {1: q1 + 1}, None, (PARAM, 1, Q_EVEN)),
        ("q of 2^36", {p0: 1 << 36}, None, (PARAM, p0, Q_RANGE)),
        ("q of 2^63 + q", {0: (1 << 63) + primes[0]}, None, (PARAM, 0, Q_RANGE)),
        ("q of 1", {2: 1}, None, (PARAM, 2, Q_RANGE)),
        ("q not 1 mod 2N", {1: q1 + 2}, None, (PARAM, 1, Q_MOD)),
        ("q = 1 + N", {0: 1 + (1 << log_n) * 1001}, None, (PARAM, 0, Q_MOD)),
        ("psi of 1", None, {0: 1}, (PARAM, 0, PSI_RANGE)),
        ("psi of q", None, {p0 + 1: primes[p0 + 1]}, (PARAM, p0 + 1, PSI_RANGE)),
        ("psi of 2^63", None, {2: 1 << 63}, (PARAM, 2, PSI_RANGE)),
        ("psi of order N", None, {1: model.frs_ks_m_powmod(
            model.frs_ks_m_find_psi(q1, log_n, 5), 2, q1)}, (PARAM, 1, PSI_ORDER)),
        ("two failures, lowest entry", {2: 4}, {1: 1}, (PARAM, 1, PSI_RANGE)),
        ("two checks of one entry, lowest check", {0: primes[0] + 1}, {0: 0}, (PARAM, 0, Q_EVEN)),
        ("equal Q moduli of two digits", {2: primes[0]}, {2: model.frs_ks_m_find_psi(
            primes[0], log_n, 9)}, (PARAM, 2, DISTINCT)),
        ("Q modulus equal to a P modulus", {p0 + 1: primes[1]}, {p0 + 1: model.frs_ks_m_find_psi(
            primes[1], log_n, 9)}, (PARAM, p0 + 1, DISTINCT)),
        ("entry above L equal to q_0 is unused", {3: primes[0]}, None, (OK, 0, 0)),
        ("entry above L out of range is unused", {3: 4}, None, (OK, 0, 0)),
        ("composite Q modulus", {1: composite}, {1: composite_psi.value}, (PARAM, 1, INVERSE)),
        ("per-entry failure before DISTINCT", {2: primes[0], p0: 6}, {
            2: model.frs_ks_m_find_psi(primes[0], log_n, 9)}, (PARAM, p0, Q_EVEN)),
    ]
    for what, changes, psi_changes, want in cases:
        got = run(changes or {}, psi_changes)
        chk.expect(got[:3] == want and got[3:] == (0, 0),
                   f"parameter check '{what}': model {got}, expected {want}")

    # A composite P modulus with K = 1 has no inverse to check and is used.
    job = Job(model, log_n, 2, 2, 1, 1, primes[:2], [model.frs_ks_m_small_prime(log_n, 0)])
    random_inputs(job, rng)
    model.frs_ks_mem_wr64(job.prm + 16 * 2, composite)
    model.frs_ks_mem_wr64(job.prm + 16 * 2 + 8, composite_psi.value)
    chk.expect(model.frs_ks_m_job_run(job.handle, -1, 0) == OK,
               "a composite P modulus that passes every check is used")
    job.free()

    # Python's own checks on random changes of the parameter words
    agree = trials = 0
    for _ in range(60):
        qs = list(primes)
        psis = [Limb(q, log_n).psi for q in qs]
        entry = rng.randrange(kl + k)
        kind = rng.randrange(4)
        if kind == 0:
            qs[entry] = rng.randrange(1 << 37)
        elif kind == 1:
            psis[entry] = rng.randrange(qs[entry] + 3)
        elif kind == 2:
            qs[entry] = qs[rng.randrange(kl + k)]
            psis[entry] = psis[primes.index(qs[entry])]
        else:
            qs[entry] = qs[entry] + (2 << log_n)
        used = list(range(l)) + [kl + kk for kk in range(k)]
        want = (OK, 0, 0)
        for e in used:
            q, psi = qs[e], psis[e]
            check = 0
            if q < 3 or q >= 1 << 36:
                check = Q_RANGE
            elif q % 2 == 0:
                check = Q_EVEN
            elif q % (2 << log_n) != 1:
                check = Q_MOD
            elif psi <= 1 or psi >= q:
                check = PSI_RANGE
            elif pow(psi, 1 << log_n, q) != q - 1:
                check = PSI_ORDER
            if check:
                want = (PARAM, e, check)
                break
        if want[0] == OK:
            for b in used:
                if any(qs[a] == qs[b] for a in used if a < b):
                    want = (PARAM, b, DISTINCT)
                    break
        if want[0] == OK:
            p_all = product(qs[kl + kk] for kk in range(k))
            failing = []
            for i in range(l):
                j = i // alpha
                digit = [x for x in range(j * alpha, min((j + 1) * alpha, l))]
                hat = product(qs[x] for x in digit if x != i) % qs[i]
                for x in (hat, p_all % qs[i]):
                    if pow(x, qs[i] - 2, qs[i]) * x % qs[i] != 1:
                        failing.append(i)
            for kk in range(k):
                p = qs[kl + kk]
                hat = product(qs[kl + x] for x in range(k) if x != kk) % p
                if pow(hat, p - 2, p) * hat % p != 1:
                    failing.append(kl + kk)
            if failing:
                want = (PARAM, min(failing), INVERSE)
        job = Job(model, log_n, l, kl, k, alpha, primes[:kl], primes[kl:])
        for e in range(kl + k):
            model.frs_ks_mem_wr64(job.prm + 16 * e, qs[e])
            model.frs_ks_mem_wr64(job.prm + 16 * e + 8, psis[e])
        if want[0] == OK:
            random_inputs(job, rng)
        model.frs_ks_m_job_run(job.handle, -1, 0)
        got = (model.frs_ks_m_job_status(job.handle), model.frs_ks_m_job_limb(job.handle),
               model.frs_ks_m_job_check(job.handle))
        job.free()
        trials += 1
        if got == want:
            agree += 1
        else:
            print(f"  parameters q {qs} psi {psis}: model {got}, expected {want}")
    chk.expect(agree == trials, f"random parameter changes: {agree} of {trials} agree")


# the area, limb and step of one word out of range, as the step table places its first read
def check_input_range(model, chk, rng):
    log_n = 10
    l, kl, k, alpha = 3, 4, 2, 2
    primes = distinct_primes(model, log_n, kl + k, start=6)

    def run(area, limb, word, value, scratch=False):
        job = Job(model, log_n, l, kl, k, alpha, primes[:kl], primes[kl:])
        random_inputs(job, rng)
        if scratch:
            model.frs_ks_m_job_corrupt_scratch(job.handle, limb, word, value)
        else:
            model.frs_ks_mem_wr64(job.areas[area] + 8 * (job.n * limb + word), value)
        model.frs_ks_m_job_run(job.handle, -1, 0)
        result = (model.frs_ks_m_job_status(job.handle), model.frs_ks_m_job_area(job.handle),
                  model.frs_ks_m_job_limb(job.handle), model.frs_ks_m_job_step(job.handle))
        job.free()
        return result

    dnum, names = geometry(l, k, alpha)
    steps = {SCR_Y: 1, SCR_EP: 2, SCR_EQ: 4, SCR_W: 3, SCR_Z: 4}
    q_of = primes[:l] + primes[kl:]
    cases = []
    for i in range(l):
        cases.append((f"d_{i}", AREA_INPUT, i, q_of[i], False, 1))
    for j in range(dnum):
        for c in range(2):
            for t in range(l + k):
                number = (2 * j + c) * (kl + k) + (t if t < l else kl + t - l)
                cases.append((f"key ({j},{c},{t})", AREA_KEY, number, q_of[t], False,
                              2 if t >= l else 4))
    for limb, (kind, part, target) in sorted(names.items()):
        modulus = q_of[target] if kind in (SCR_Y, SCR_EQ, SCR_Z) else q_of[l + target]
        cases.append((f"scratch limb {limb}", AREA_SCRATCH, limb, modulus, True, steps[kind]))
    for what, area, limb, modulus, scratch, step in cases:
        word = rng.randrange(1 << log_n)
        value = rng.choice([modulus, modulus + 1, 1 << 36, (1 << 63) | 5])
        got = run(area, limb, word, value, scratch)
        chk.expect(got == (INPUT_RANGE, area, limb, step),
                   f"INPUT_RANGE in {what}: model {got}, expected {(INPUT_RANGE, area, limb, step)}")

    # a key limb of a Q limb at or above L is never read
    job = Job(model, log_n, l, kl, k, alpha, primes[:kl], primes[kl:])
    random_inputs(job, rng)
    model.frs_ks_mem_wr64(job.areas[AREA_KEY] + 8 * (job.n * (kl - 1) + 3), 1 << 40)
    chk.expect(model.frs_ks_m_job_run(job.handle, -1, 0) == OK, "key limb of q_(KL-1) unread")
    # a corrupted word in range changes the result as it is read back
    before = [model.frs_ks_m_job_out_word(job.handle, 0, w) for w in range(job.n)]
    model.frs_ks_m_job_corrupt_scratch(job.handle, 0, 17, 1)
    model.frs_ks_m_job_run(job.handle, -1, 0)
    after = [model.frs_ks_m_job_out_word(job.handle, 0, w) for w in range(job.n)]
    chk.expect(model.frs_ks_m_job_status(job.handle) == OK and before != after,
               "a scratch word changed in range is used as read back")
    job.free()


def check_chain(model, chk, rng):
    log_n = 10
    primes = distinct_primes(model, log_n, 5, start=9)
    first = Job(model, log_n, 3, 3, 2, 2, primes[:3], primes[3:])
    random_inputs(first, rng)
    chk.expect(model.frs_ks_m_job_run(first.handle, -1, 0) == OK, "first job of a chain")
    second = Job(model, log_n, 3, 3, 2, 2, primes[:3], primes[3:], base=first.end + 0x10000)
    random_inputs(second, rng)
    chk.expect(model.frs_ks_m_job_run(second.handle, first.handle, 3) == OK, "chained job")
    chained = [[model.frs_ks_m_job_out_word(second.handle, i, w) for w in range(second.n)]
               for i in range(6)]
    for i in range(3):
        words = [model.frs_ks_m_job_out_word(first.handle, 3 + i, w) for w in range(first.n)]
        second.write_limb(AREA_INPUT, i, words)
    model.frs_ks_m_job_run(second.handle, -1, 0)
    direct = [[model.frs_ks_m_job_out_word(second.handle, i, w) for w in range(second.n)]
              for i in range(6)]
    chk.expect(chained == direct, "chained job takes u1 of the first as its input")
    first.free()
    second.free()


def main():
    rng = random.Random(20262)
    chk = Checker()
    with tempfile.TemporaryDirectory() as work:
        try:
            model = build_model(work)
        except (subprocess.CalledProcessError, OSError) as error:
            print(f"crosscheck: model build failed: {error}")
            print("0 passed, 1 failed")
            return 1
        for step in (check_transforms, check_geometry, check_images, check_meaning,
                     check_validation, check_params, check_input_range, check_chain):
            start = time.time()
            step(model, chk, rng)
            print(f"{step.__name__}: {time.time() - start:.1f} s", flush=True)
    print(f"{chk.passed} passed, {chk.failed} failed")
    return 0 if chk.failed == 0 and chk.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
