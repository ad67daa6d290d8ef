#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 8
#define R_BITS 36

struct limb {
    uint64_t consts[8];
    uint64_t *input;
    uint64_t *expect;
};

static struct limb limbs[SLOTS];

static uint64_t rng_state;

static uint64_t rng_next(void)
{
    uint64_t z = (rng_state += 0x9e3779b97f4a7c15ULL);

    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
}

static uint64_t mul_mod(uint64_t a, uint64_t b, uint64_t q)
{
    return (uint64_t)(((u128)a * b) % q);
}

static uint64_t pow_mod(uint64_t base, uint64_t exp, uint64_t q)
{
    uint64_t result = 1 % q;

    base %= q;
    while (exp) {
        if (exp & 1)
            result = mul_mod(result, base, q);
        base = mul_mod(base, base, q);
        exp >>= 1;
    }
    return result;
}

static uint64_t inv_mod(uint64_t x, uint64_t q)
{
    return pow_mod(x, q - 2, q);
}

static int is_prime(uint64_t n)
{
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
    uint64_t d = n - 1;
    int s = 0;

    if (n < 2)
        return 0;
    for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++)
        if (n % bases[i] == 0)
            return n == bases[i];
    while ((d & 1) == 0) {
        d >>= 1;
        s++;
    }
    for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++) {
        uint64_t x = pow_mod(bases[i], d, n);
        int witness = 1;

        if (x == 1 || x == n - 1)
            continue;
        for (int r = 1; r < s; r++) {
            x = mul_mod(x, x, n);
            if (x == n - 1) {
                witness = 0;
                break;
            }
        }
        if (witness)
            return 0;
    }
    return 1;
}

static unsigned brv(unsigned x, int bits)
{
    unsigned r = 0;

    for (int i = 0; i < bits; i++)
        r |= ((x >> i) & 1u) << (bits - 1 - i);
    return r;
}

/* q = 1 mod 2N, prime, just below 2^bits, from a random starting point */
static uint64_t find_prime(int log_n, int bits)
{
    uint64_t step = (uint64_t)2 << log_n;
    uint64_t top = ((uint64_t)1 << bits) - 1;
    uint64_t span = top / step;
    uint64_t window = span > 1024 ? span / 256 : span / 4;
    uint64_t k = span - rng_next() % (window + 1);

    for (; k > 0; k--) {
        uint64_t q = k * step + 1;

        if (q <= top && is_prime(q))
            return q;
    }
    return 0;
}

/* primitive 2N-th root of unity */
static uint64_t find_psi(uint64_t q, int log_n)
{
    uint64_t n = (uint64_t)1 << log_n;

    for (;;) {
        uint64_t g = 2 + rng_next() % (q - 3);
        uint64_t psi = pow_mod(g, (q - 1) / (2 * n), q);

        if (pow_mod(psi, n, q) == q - 1)
            return psi;
    }
}

/* merged Cooley-Tukey forward transform, natural order in, bit-reversed order out */
static void forward(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;
    unsigned t = n;

    for (unsigned m = 1; m < n; m <<= 1) {
        t >>= 1;
        for (unsigned i = 0; i < m; i++) {
            uint64_t w = pow_mod(psi, brv(m + i, log_n), q);

            for (unsigned j = 2 * i * t; j < 2 * i * t + t; j++) {
                uint64_t u = a[j];
                uint64_t v = mul_mod(a[j + t], w, q);

                a[j] = (u + v) % q;
                a[j + t] = (u + q - v) % q;
            }
        }
    }
}

/* Gentleman-Sande inverse with a separate scaling pass */
static void inverse(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;
    unsigned t = 1;
    uint64_t psi_inv = inv_mod(psi, q);
    uint64_t n_inv = inv_mod(n, q);

    for (unsigned m = n; m > 1; m >>= 1) {
        unsigned h = m >> 1;

        for (unsigned i = 0; i < h; i++) {
            uint64_t w = pow_mod(psi_inv, brv(h + i, log_n), q);

            for (unsigned j = 2 * i * t; j < 2 * i * t + t; j++) {
                uint64_t u = a[j];
                uint64_t v = a[j + t];

                a[j] = (u + v) % q;
                a[j + t] = mul_mod((u + q - v) % q, w, q);
            }
        }
        t <<= 1;
    }
    for (unsigned j = 0; j < n; j++)
        a[j] = mul_mod(a[j], n_inv, q);
}

/* word k of the input, straight from the definition */
static uint64_t forward_word(const uint64_t *a, unsigned k, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;
    uint64_t step = pow_mod(psi, 2 * (uint64_t)brv(k, log_n) + 1, q);
    uint64_t x = 1, sum = 0;

    for (unsigned j = 0; j < n; j++) {
        sum = (sum + mul_mod(a[j], x, q)) % q;
        x = mul_mod(x, step, q);
    }
    return sum;
}

/* q^-1 mod 2^36 by Newton iteration */
static uint64_t inv_pow2(uint64_t q)
{
    uint64_t x = q;

    for (int i = 0; i < 6; i++)
        x *= 2 - q * x;
    return x & (((uint64_t)1 << R_BITS) - 1);
}

static uint64_t mont(uint64_t x, uint64_t q)
{
    return (uint64_t)((((u128)x) << R_BITS) % q);
}

/*
 * Builds limb data in a slot. Patterns: 0 random coefficients, 1 every input residue q - 1,
 * 2 random input residues. Returns 0 when the reference checks itself without error.
 */
int frs_ref_limb(int slot, int log_n, int log_n_max, int bits, int pattern, int seed)
{
    struct limb *l = &limbs[slot % SLOTS];
    unsigned n = 1u << log_n;
    int lo = (log_n_max + 1) / 2;
    uint64_t q, psi, psi_inv, n_inv, r;
    uint64_t *check;
    int errors = 0;

    rng_state = (uint64_t)seed * 0x2545f4914f6cdd1dULL + (uint64_t)slot;
    q = find_prime(log_n, bits);
    if (q == 0) {
        fprintf(stderr, "intt_ref: no prime below 2^%d for N = 2^%d\n", bits, log_n);
        return -1;
    }
    psi = find_psi(q, log_n);
    psi_inv = inv_mod(psi, q);
    n_inv = inv_mod(n, q);
    r = (uint64_t)1 << R_BITS;

    free(l->input);
    free(l->expect);
    l->input = (uint64_t *)malloc(n * sizeof(uint64_t));
    l->expect = (uint64_t *)malloc(n * sizeof(uint64_t));
    check = (uint64_t *)malloc(n * sizeof(uint64_t));

    l->consts[0] = q;
    l->consts[1] = (r - inv_pow2(q)) & (r - 1);
    errors += ((q * inv_pow2(q)) & (r - 1)) != 1;
    l->consts[2] = mont(1, q);
    l->consts[3] = mont(psi_inv, q);
    l->consts[4] = mont(pow_mod(psi_inv, (uint64_t)1 << lo, q), q);
    l->consts[5] = mont(n_inv, q);
    l->consts[6] = mont(mul_mod(pow_mod(psi_inv, n / 2, q), n_inv, q), q);
    l->consts[7] = psi;

    if (pattern == 0) {
        for (unsigned j = 0; j < n; j++)
            l->expect[j] = rng_next() % q;
        for (unsigned j = 0; j < n; j++)
            l->input[j] = l->expect[j];
        forward(l->input, log_n, q, psi);
        for (unsigned j = 0; j < n; j++)
            check[j] = l->input[j];
        inverse(check, log_n, q, psi);
        for (unsigned j = 0; j < n; j++)
            errors += check[j] != l->expect[j];
    } else {
        for (unsigned k = 0; k < n; k++)
            l->input[k] = pattern == 1 ? q - 1 : rng_next() % q;
        for (unsigned k = 0; k < n; k++)
            l->expect[k] = l->input[k];
        inverse(l->expect, log_n, q, psi);
        for (unsigned j = 0; j < n; j++)
            check[j] = l->expect[j];
        forward(check, log_n, q, psi);
        for (unsigned k = 0; k < n; k++)
            errors += check[k] != l->input[k];
    }

    /* a few words of the input against the definition of the transform */
    for (int s = 0; s < 4; s++) {
        unsigned k = (s == 0) ? 0 : (s == 1 ? n - 1 : (unsigned)(rng_next() % n));

        errors += forward_word(l->expect, k, log_n, q, psi) != l->input[k];
    }

    free(check);
    if (errors)
        fprintf(stderr, "intt_ref: %d self-check errors in slot %d\n", errors, slot);
    return errors ? -1 : 0;
}

/* 0 q, 1 -q^-1 mod 2^36, 2 R mod q, 3 psi^-1, 4 psi^-(2^LO), 5 N^-1, 6 psi^-(N/2) N^-1, 7 psi */
uint64_t frs_ref_const(int slot, int which)
{
    return limbs[slot % SLOTS].consts[which & 7];
}

uint64_t frs_ref_input(int slot, int index)
{
    return limbs[slot % SLOTS].input[index];
}

uint64_t frs_ref_expect(int slot, int index)
{
    return limbs[slot % SLOTS].expect[index];
}

#ifdef __cplusplus
}
#endif
