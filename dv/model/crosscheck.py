#!/usr/bin/env python3
"""Cross-check of the C reference model against galois at small sizes."""

import ctypes
import os
import random
import subprocess
import sys
import tempfile
import time

try:
    import galois
except ImportError:
    sys.stderr.write("crosscheck: the Python package galois is required (pip install galois)\n")
    sys.exit(1)

HERE = os.path.dirname(os.path.abspath(__file__))
U64 = ctypes.c_uint64
INT = ctypes.c_int

FAIL_NAMES = {0: "NONE", 1: "LOGN", 2: "LEVEL", 3: "MOD_RANGE", 4: "MOD_CONGRUENCE",
              5: "ROOT", 6: "DUPLICATE", 7: "INVERSE"}


class Checker:
    def __init__(self):
        self.checks = 0
        self.failures = 0

    def expect(self, condition, what):
        self.checks += 1
        if not condition:
            self.failures += 1
            print(f"MISMATCH {what}")
            if self.failures > 20:
                sys.exit("crosscheck: too many mismatches")


def build_model(work):
    lib = os.path.join(work, "libfrsmodel.so")
    subprocess.run(["gcc", "-shared", "-fPIC", "-O2", "-Wall", os.path.join(HERE, "frs_model.c"),
                    "-o", lib, "-lcrypto"], check=True)
    model = ctypes.CDLL(lib)
    signatures = {
        "frs_m_mulmod": (U64, [U64, U64, U64]),
        "frs_m_powmod": (U64, [U64, U64, U64]),
        "frs_m_is_prime": (INT, [U64]),
        "frs_m_find_psi": (U64, [U64, INT, U64]),
        "frs_m_brv": (U64, [U64, INT]),
        "frs_m_ntt_fwd": (None, [ctypes.POINTER(U64), INT, U64, U64]),
        "frs_m_ntt_inv": (None, [ctypes.POINTER(U64), INT, U64, U64]),
        "frs_m_params_new": (INT, [INT, INT, INT, INT, INT]),
        "frs_m_params_free": (None, [INT]),
        "frs_m_params_new_bits": (INT, [INT, INT, INT, INT, INT]),
        "frs_m_params_set_cfg": (None, [INT, INT, INT, INT]),
        "frs_m_params_set_limb": (None, [INT, INT, U64, U64]),
        "frs_m_params_q": (U64, [INT, INT]),
        "frs_m_params_psi": (U64, [INT, INT]),
        "frs_m_commit_check": (INT, [INT, INT, INT, ctypes.POINTER(INT)]),
        "frs_m_params_set_composite": (INT, [INT, INT]),
        "frs_m_job_new": (INT, [INT, INT, INT, INT, INT]),
        "frs_m_job_free": (None, [INT]),
        "frs_m_job_words": (INT, [INT]),
        "frs_m_job_in_word": (U64, [INT, INT, INT]),
        "frs_m_job_scr_word": (U64, [INT, INT, INT]),
        "frs_m_job_out_word": (U64, [INT, INT, INT]),
        "frs_m_coef_put": (None, [INT, U64]),
        "frs_m_check_coef": (INT, [INT, INT, ctypes.POINTER(INT)]),
        "frs_m_crt": (INT, [INT, ctypes.POINTER(U64), ctypes.POINTER(U64), INT,
                            ctypes.POINTER(U64)]),
    }
    for name, (restype, argtypes) in signatures.items():
        function = getattr(model, name)
        function.restype = restype
        function.argtypes = argtypes
    return model


def brv(k, bits):
    return int(format(k, f"0{bits}b")[::-1], 2) if bits else 0


def to_words(value, words):
    return [(value >> (64 * w)) & ((1 << 64) - 1) for w in range(words)]


def encode(x, q_product, signed):
    words = (q_product.bit_length() + 63) // 64
    if signed and x >= (q_product + 1) // 2:
        x += (1 << (64 * words)) - q_product
    return to_words(x, words)


def field(q):
    # python arithmetic, because compiling a field for every small prime takes seconds
    return galois.GF(q, compile="python-calculate")


def crt_reference(residues, primes):
    return int(galois.crt(residues, primes)) if len(primes) > 1 else residues[0]


def model_primes(model, log_n, count, sizes, seed):
    handle = model.frs_m_params_new(log_n, count, 0, sizes, seed)
    assert handle >= 0, "model could not make a parameter set"
    primes = [model.frs_m_params_q(handle, i) for i in range(count)]
    roots = [model.frs_m_params_psi(handle, i) for i in range(count)]
    model.frs_m_params_free(handle)
    return primes, roots


def check_primes(model, check):
    for log_n in (10, 12, 16):
        for sizes in (0, 1, 2):
            primes, roots = model_primes(model, log_n, 24, sizes, 7 + sizes)
            two_n = 2 << log_n
            check.expect(len(set(primes)) == 24, f"distinct primes logN {log_n} sizes {sizes}")
            for q, psi in zip(primes, roots):
                check.expect(galois.is_prime(q), f"{q} is prime")
                check.expect(q < 1 << 36 and q > two_n and q % two_n == 1,
                             f"{q} is 1 mod 2N and below 2^36")
                check.expect(pow(psi, two_n // 2, q) == q - 1, f"psi {psi} of {q} has order 2N")
            if sizes == 1:
                check.expect(min(primes) >= 1 << 35, f"large primes at logN {log_n}")
            if sizes == 2:
                check.expect(max(primes) < 1 << (log_n + 12), f"small primes at logN {log_n}")
    for log_n, lvl, bits in ((10, 2, 64), (10, 4, 128), (10, 4, 129), (12, 13, 448),
                             (10, 24, 832), (10, 24, 833), (16, 24, 768), (10, 1, 36)):
        handle = model.frs_m_params_new_bits(log_n, lvl, 1, bits, 3)
        check.expect(handle >= 0, f"parameter set of {bits} bits at L {lvl}")
        if handle < 0:
            continue
        primes = [model.frs_m_params_q(handle, i) for i in range(lvl)]
        product = 1
        for q in primes:
            product *= q
        check.expect(product.bit_length() == bits and len(set(primes)) == lvl and
                     all(galois.is_prime(q) and q % (2 << log_n) == 1 for q in primes),
                     f"Q of exactly {bits} bits at L {lvl}")
        model.frs_m_params_free(handle)
    again, _ = model_primes(model, 12, 6, 0, 99)
    first, _ = model_primes(model, 12, 6, 0, 99)
    check.expect(again == first, "primes are deterministic in the seed")
    for n in (2, 3, 4, 97, 561, 1105, (1 << 36) - 5, 68719403009, 3215031751, 4759123141):
        check.expect(bool(model.frs_m_is_prime(n)) == galois.is_prime(n), f"is_prime({n})")


def check_transforms(model, check, rng):
    cases = []
    for log_n in (2, 4, 6, 8, 10):
        for sizes in (1, 2):
            primes, _ = model_primes(model, log_n, 2, sizes, log_n)
            cases += [(log_n, q) for q in primes]
    for log_n, q in cases:
        n = 1 << log_n
        psi = int(field(q).primitive_root_of_unity(2 * n))
        psi_inv = pow(psi, -1, q)
        a = [rng.randrange(q) for _ in range(n)]

        array = (U64 * n)(*a)
        model.frs_m_ntt_fwd(array, log_n, q, psi)
        forward = list(array)

        # galois: B_m = sum_j (a_j psi^j) w^(m j) with w = psi^2, and A_k = B_brv(k)
        weighted = [a[j] * pow(psi, j, q) % q for j in range(n)]
        spectrum = [int(v) for v in galois.ntt(weighted, modulus=q)]
        expected = [spectrum[brv(k, log_n)] for k in range(n)]
        check.expect(forward == expected, f"forward NTT N={n} q={q}")

        if n <= 64:
            direct = [sum(a[j] * pow(psi, (2 * brv(k, log_n) + 1) * j, q) for j in range(n)) % q
                      for k in range(n)]
            check.expect(forward == direct, f"forward NTT against the definition N={n} q={q}")

        model.frs_m_ntt_inv(array, log_n, q, psi)
        inverse = list(array)
        natural = [forward[brv(m, log_n)] for m in range(n)]
        unweighted = [int(v) for v in galois.intt(natural, modulus=q)]
        reference = [unweighted[j] * pow(psi_inv, j, q) % q for j in range(n)]
        check.expect(inverse == reference, f"inverse NTT against galois N={n} q={q}")
        check.expect(inverse == a, f"inverse NTT undoes the forward N={n} q={q}")


def check_crt(model, check, rng):
    for lvl in list(range(1, 25)) + [24, 24]:
        primes, _ = model_primes(model, 10, lvl, rng.randrange(3), rng.randrange(1 << 20))
        q_product = 1
        for q in primes:
            q_product *= q
        values = [rng.randrange(q_product) for _ in range(6)]
        values += [0, 1, q_product - 1, (q_product - 1) // 2, (q_product + 1) // 2]
        for x in values:
            residues = [x % q for q in primes]
            # galois.crt needs two moduli or more
            reference = int(galois.crt(residues, primes)) if lvl > 1 else residues[0]
            check.expect(reference == x, "galois.crt round trip")
            for signed in (0, 1):
                out = (U64 * 14)()
                words = model.frs_m_crt(lvl, (U64 * lvl)(*primes), (U64 * lvl)(*residues), signed,
                                        out)
                expected = encode(reference, q_product, signed)
                check.expect(words == len(expected) and list(out)[:words] == expected,
                             f"CRT L={lvl} signed={signed} x={x:#x}")


def check_jobs(model, check):
    for log_n, lvl, signed, coef, pattern, sizes in (
            (4, 3, 1, 0, 0, 0), (5, 1, 1, 0, 2, 1), (5, 1, 0, 0, 2, 2), (6, 24, 1, 0, 1, 1),
            (6, 24, 0, 1, 2, 1), (4, 7, 1, 1, 3, 0), (10, 4, 0, 0, 0, 0),
            (9, 5, 1, 0, 4, 0), (9, 24, 0, 1, 4, 1)):
        n = 1 << log_n
        # galois transforms with its own root, so the job takes psi with psi^2 equal to it
        params = model.frs_m_params_new(log_n, lvl, signed, sizes, log_n * 100 + lvl)
        primes = [model.frs_m_params_q(params, i) for i in range(lvl)]
        roots = [int(field(q).primitive_root_of_unity(2 * n)) for q in primes]
        for i, (q, psi) in enumerate(zip(primes, roots)):
            model.frs_m_params_set_limb(params, i, q, psi)
        job = model.frs_m_job_new(params, lvl, coef, pattern, 5)
        check.expect(job >= 0, f"job logN {log_n} L {lvl} was made")
        if job < 0:
            continue
        q_product = 1
        for q in primes:
            q_product *= q

        # expected residues through galois, from the input image alone
        residues = []
        for i, (q, psi) in enumerate(zip(primes, roots)):
            image = [model.frs_m_job_in_word(job, i, k) for k in range(n)]
            if coef:
                limb = image
            else:
                natural = [image[brv(m, log_n)] for m in range(n)]
                weighted = [int(v) for v in galois.intt(natural, modulus=q)]
                psi_inv = pow(psi, -1, q)
                limb = [weighted[j] * pow(psi_inv, j, q) % q for j in range(n)]
            scratch = [model.frs_m_job_scr_word(job, i, k) for k in range(n)]
            check.expect(scratch == limb, f"job scratch limb {i} logN {log_n} L {lvl}")
            residues.append(limb)

        words = model.frs_m_job_words(job)
        check.expect(words == (q_product.bit_length() + 63) // 64, "job W")
        limb_out = INT()
        for k in range(n):
            x = crt_reference([residues[i][k] for i in range(lvl)], primes)
            expected = encode(x, q_product, signed)
            got = [model.frs_m_job_out_word(job, k, w) for w in range(words)]
            check.expect(got == expected, f"job output coefficient {k} logN {log_n} L {lvl}")
            for w, value in enumerate(got):
                model.frs_m_coef_put(w, value)
            check.expect(model.frs_m_check_coef(job, k, ctypes.byref(limb_out)) == 0,
                         f"coefficient check accepts the expected value {k}")

        # the coefficient check must catch a wrong value, a wrong sign and a range error
        for k in range(min(n, 8)):
            got = [model.frs_m_job_out_word(job, k, w) for w in range(words)]
            bad = list(got)
            bad[0] ^= 1 << (k % 64)
            for w, value in enumerate(bad):
                model.frs_m_coef_put(w, value)
            check.expect(model.frs_m_check_coef(job, k, ctypes.byref(limb_out)) != 0,
                         f"coefficient check rejects a flipped bit {k}")
            x = crt_reference([residues[i][k] for i in range(lvl)], primes)
            wrong = encode(x, q_product, 0 if signed else 1) if x >= (q_product + 1) // 2 \
                else to_words(x + q_product, words) if x + q_product < 1 << (64 * words) else None
            if wrong is not None and wrong != got:
                for w, value in enumerate(wrong):
                    model.frs_m_coef_put(w, value)
                check.expect(model.frs_m_check_coef(job, k, ctypes.byref(limb_out)) != 0,
                             f"coefficient check rejects X offset by Q {k}")
        model.frs_m_job_free(job)
        model.frs_m_params_free(params)


def check_commit(model, check):
    limb = INT()

    def verdict(log_n, lvl, primes, roots, log_n_max=16, l_max=24):
        handle = model.frs_m_params_new(10, 1, 0, 0, 1)
        model.frs_m_params_set_cfg(handle, log_n, lvl, 0)
        for i, (q, psi) in enumerate(zip(primes, roots)):
            model.frs_m_params_set_limb(handle, i, q, psi)
        code = model.frs_m_commit_check(handle, log_n_max, l_max, ctypes.byref(limb))
        model.frs_m_params_free(handle)
        return code, limb.value

    primes, roots = model_primes(model, 12, 4, 0, 3)
    # two primes that are 1 mod 2N give a composite modulus that is 1 mod 2N and has a root
    factors = [40961, 65537]
    composite = factors[0] * factors[1]
    composite_root = int(galois.crt([int(field(f).primitive_root_of_unity(8192)) for f in factors],
                                    factors))
    check.expect(all(galois.is_prime(f) and f % 8192 == 1 for f in factors) and
                 pow(composite_root, 4096, composite) == composite - 1 and
                 pow(2, composite - 1, composite) != 1, "composite modulus with a root")

    cases = [
        ((12, 4, primes, roots), (0, 0)),
        ((9, 4, primes, roots), (1, 0)),
        ((17, 4, primes, roots), (1, 0)),
        ((12, 0, primes, roots), (2, 0)),
        ((12, 25, primes, roots), (2, 0)),
        ((12, 4, primes[:2] + [1 << 36] + primes[3:], roots), (3, 2)),
        ((12, 4, primes[:1] + [8192] + primes[2:], roots), (3, 1)),
        ((12, 4, primes[:1] + [8193] + primes[2:], roots[:1] + [8192] + roots[2:]), (5, 1)),
        ((12, 4, primes[:3] + [primes[3] + 2], roots), (4, 3)),
        ((12, 4, primes, roots[:1] + [1] + roots[2:]), (5, 1)),
        ((12, 4, primes, roots[:2] + [primes[2]] + roots[3:]), (5, 2)),
        ((12, 4, primes[:2] + [primes[0]] + primes[3:], roots[:2] + [roots[0]] + roots[3:]),
         (6, 2)),
    ]
    cases.append(((12, 4, primes[:1] + [composite] + primes[2:],
                   roots[:1] + [composite_root] + roots[2:]), (7, 1)))
    for (log_n, lvl, qs, ps), expected in cases:
        got = verdict(log_n, lvl, qs, ps)
        check.expect(got == expected, f"commit check {FAIL_NAMES[expected[0]]}: got {got}")
    # the model's own composite modulus is rejected by the inverse check alone
    for log_n in (10, 12, 13):
        handle = model.frs_m_params_new(log_n, 3, 1, 0, 5)
        made = model.frs_m_params_set_composite(handle, 1)
        q = model.frs_m_params_q(handle, 1)
        psi = model.frs_m_params_psi(handle, 1)
        check.expect(made == 0 and not galois.is_prime(q) and q < 1 << 36 and
                     q % (2 << log_n) == 1 and pow(psi, 1 << log_n, q) == q - 1,
                     f"composite modulus at logN {log_n}: {q}")
        code = model.frs_m_commit_check(handle, 16, 24, ctypes.byref(limb))
        check.expect((code, limb.value) == (7, 1), f"composite modulus fails INVERSE: {code}")
        model.frs_m_params_free(handle)
    check.expect(verdict(12, 6, primes + primes[:2], roots + roots[:2], 12, 6)[0] == 6,
                 "commit check at the limit of a small build")
    check.expect(verdict(13, 4, primes, roots, 12, 6) == (1, 0), "LOG_N_MAX of a small build")
    check.expect(verdict(12, 7, primes, roots, 12, 6) == (2, 0), "L_MAX of a small build")


def main():
    rng = random.Random(20)
    check = Checker()
    with tempfile.TemporaryDirectory() as work:
        model = build_model(work)
        for step in (check_primes, check_transforms, check_crt, check_jobs, check_commit):
            before = check.failures
            start = time.time()
            if step in (check_transforms, check_crt):
                step(model, check, rng)
            else:
                step(model, check)
            print(f"{step.__name__[6:]}: {'ok' if check.failures == before else 'FAILED'}"
                  f" ({time.time() - start:.1f} s)")
    print(f"{check.checks - check.failures} passed, {check.failures} failed")
    return 0 if check.failures == 0 and check.checks > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
