#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 16
#define R_BITS 36

enum { KIND_LO, KIND_HI_TW, KIND_HI_FAC, KIND_CONST };
enum { Q_RANDOM, Q_LARGEST, Q_SMALLEST };
enum { PAT_RANDOM, PAT_ZERO, PAT_QM1, PAT_MIXED };

struct limb {
    int log_n;
    int inverse;
    uint64_t q;
    uint64_t psi;
    uint64_t *input;
    uint64_t *output;
    uint64_t *scratch;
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

static int is_prime(uint64_t n)
{
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23};
    uint64_t d = n - 1;
    int s = 0;

    if (n < 2)
        return 0;
    for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++)
        if (n % bases[i] == 0)
            return n == bases[i];
    while (!(d & 1)) {
        d >>= 1;
        s++;
    }
    for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++) {
        uint64_t x = pow_mod(bases[i], d, n);
        int r;

        if (x == 1 || x == n - 1)
            continue;
        for (r = 1; r < s; r++) {
            x = mul_mod(x, x, n);
            if (x == n - 1)
                break;
        }
        if (r == s)
            return 0;
    }
    return 1;
}

/* q = 1 mod 2N, prime, below 2^36 */
static uint64_t pick_q(int log_n, int qsel)
{
    uint64_t step = 2ULL << log_n;
    uint64_t q;

    if (qsel == Q_SMALLEST) {
        for (q = step + 1;; q += step)
            if (is_prime(q))
                return q;
    }
    if (qsel == Q_LARGEST) {
        q = (((1ULL << R_BITS) - 2) / step) * step + 1;
    } else {
        int bits = 24 + (int)(rng_next() % 13);

        if (bits <= log_n + 2)
            bits = log_n + 3;
        q = ((rng_next() & ((1ULL << bits) - 1)) / step) * step + 1;
        if (q < step + 1)
            q = step + 1;
    }
    for (; q > step; q -= step)
        if (is_prime(q))
            return q;
    return pick_q(log_n, Q_SMALLEST);
}

static uint64_t pick_psi(uint64_t q, int log_n)
{
    uint64_t n = 1ULL << log_n;

    for (;;) {
        uint64_t g = 2 + rng_next() % (q - 3);
        uint64_t psi = pow_mod(g, (q - 1) / (2 * n), q);

        if (psi > 1 && pow_mod(psi, n, q) == q - 1)
            return psi;
    }
}

static uint64_t inv_mod(uint64_t a, uint64_t q)
{
    return pow_mod(a, q - 2, q);
}

static unsigned reverse_bits(unsigned x, int bits)
{
    unsigned r = 0;

    for (int i = 0; i < bits; i++)
        if (x >> i & 1)
            r |= 1u << (bits - 1 - i);
    return r;
}

/* cyclic transform with root w of order n, natural order in and out */
static void cyclic_ntt(uint64_t *a, int log_n, uint64_t w, uint64_t q)
{
    unsigned n = 1u << log_n;

    for (unsigned i = 0; i < n; i++) {
        unsigned j = reverse_bits(i, log_n);

        if (i < j) {
            uint64_t t = a[i];
            a[i] = a[j];
            a[j] = t;
        }
    }
    for (unsigned len = 2; len <= n; len <<= 1) {
        uint64_t wl = pow_mod(w, n / len, q);

        for (unsigned start = 0; start < n; start += len) {
            uint64_t wj = 1;

            for (unsigned j = 0; j < len / 2; j++) {
                uint64_t u = a[start + j];
                uint64_t v = mul_mod(a[start + j + len / 2], wj, q);

                a[start + j] = (u + v) % q;
                a[start + j + len / 2] = (u + q - v) % q;
                wj = mul_mod(wj, wl, q);
            }
        }
    }
}

/* full-length negacyclic transforms */
static void forward_full(const uint64_t *in, uint64_t *out, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;
    uint64_t p = 1;

    for (unsigned i = 0; i < n; i++) {
        out[i] = mul_mod(in[i], p, q);
        p = mul_mod(p, psi, q);
    }
    cyclic_ntt(out, log_n, mul_mod(psi, psi, q), q);
}

static void inverse_full(const uint64_t *in, uint64_t *out, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;
    uint64_t psi_inv = inv_mod(psi, q);
    uint64_t n_inv = inv_mod(n % q, q);
    uint64_t p = n_inv;

    memcpy(out, in, n * sizeof *out);
    cyclic_ntt(out, log_n, mul_mod(psi_inv, psi_inv, q), q);
    for (unsigned i = 0; i < n; i++) {
        out[i] = mul_mod(out[i], p, q);
        p = mul_mod(p, psi_inv, q);
    }
}

/* direct sums, for the self-test */
static void forward_direct(const uint64_t *in, uint64_t *out, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;

    for (unsigned k = 0; k < n; k++) {
        uint64_t w = pow_mod(psi, 2 * k + 1, q), p = 1, s = 0;

        for (unsigned i = 0; i < n; i++) {
            s = (s + mul_mod(in[i], p, q)) % q;
            p = mul_mod(p, w, q);
        }
        out[k] = s;
    }
}

/* a w mod q up to 2q, with shoup = floor(w 2^64 / q) */
static uint64_t mul_lazy(uint64_t a, uint64_t w, uint64_t shoup, uint64_t q)
{
    uint64_t hi = (uint64_t)(((u128)a * shoup) >> 64);

    return a * w - hi * q;
}

/* pass-1 results stored in scratch order, from the formulas of the memory format */
static void scratch_formula(struct limb *l, const uint64_t *powers)
{
    int log_n = l->log_n;
    unsigned n = 1u << log_n;
    unsigned n1 = 1u << ((log_n + 1) / 2);
    unsigned n2 = n / n1;
    uint64_t q = l->q;
    uint64_t mask = 2ULL * n - 1;
    uint64_t n_inv = inv_mod(n % q, q);
    uint64_t *shoup = (uint64_t *)malloc(2 * n * sizeof *shoup);

    for (unsigned e = 0; e < 2 * n; e++)
        shoup[e] = (uint64_t)(((u128)powers[e] << 64) / q);
    if (!l->inverse) {
        for (unsigned k1 = 0; k1 < n1; k1++)
            for (unsigned i2 = 0; i2 < n2; i2++) {
                uint64_t s = 0;

                for (unsigned i1 = 0; i1 < n1; i1++) {
                    uint64_t e = ((uint64_t)n2 * (2 * k1 + 1) * i1) & mask;
                    s += mul_lazy(l->input[n2 * i1 + i2], powers[e], shoup[e], q);
                }
                s = mul_mod(s % q, powers[((uint64_t)(2 * k1 + 1) * i2) & mask], q);
                l->scratch[i2 * n1 + k1] = s;
            }
    } else {
        for (unsigned k1 = 0; k1 < n1; k1++)
            for (unsigned i2 = 0; i2 < n2; i2++) {
                uint64_t s = 0;

                for (unsigned k2 = 0; k2 < n2; k2++) {
                    uint64_t e = (2 * n - ((2ULL * n1 * k2 * i2) & mask)) & mask;
                    s += mul_lazy(l->input[k1 + n1 * k2], powers[e], shoup[e], q);
                }
                s = mul_mod(s % q, powers[(2 * n - (((uint64_t)(2 * k1 + 1) * i2) & mask)) & mask], q);
                l->scratch[k1 * n2 + i2] = mul_mod(s, n_inv, q);
            }
    }
    free(shoup);
}

static uint64_t *powers_of(uint64_t psi, uint64_t q, unsigned count)
{
    uint64_t *p = (uint64_t *)malloc(count * sizeof *p);
    uint64_t x = 1;

    for (unsigned e = 0; e < count; e++) {
        p[e] = x;
        x = mul_mod(x, psi, q);
    }
    return p;
}

int core_ref_limb(int slot, int log_n, int inverse, int qsel, int pattern, int seed)
{
    struct limb *l;
    unsigned n = 1u << log_n;
    uint64_t *powers;

    if (slot < 0 || slot >= SLOTS || log_n < 1 || log_n > 17)
        return -1;
    l = &limbs[slot];
    rng_state = 0x5eed0000ULL + (uint64_t)seed * 1000003ULL + (uint64_t)slot * 7919ULL;
    free(l->input);
    free(l->output);
    free(l->scratch);
    l->log_n = log_n;
    l->inverse = inverse;
    l->q = pick_q(log_n, qsel);
    l->psi = pick_psi(l->q, log_n);
    l->input = (uint64_t *)malloc(n * sizeof(uint64_t));
    l->output = (uint64_t *)malloc(n * sizeof(uint64_t));
    l->scratch = (uint64_t *)malloc(n * sizeof(uint64_t));
    for (unsigned i = 0; i < n; i++) {
        uint64_t r = rng_next();

        switch (pattern) {
        case PAT_ZERO:
            l->input[i] = 0;
            break;
        case PAT_QM1:
            l->input[i] = l->q - 1;
            break;
        case PAT_MIXED:
            l->input[i] = (r & 3) == 0 ? 0 : (r & 3) == 1 ? l->q - 1 : (r >> 8) % l->q;
            break;
        default:
            l->input[i] = r % l->q;
            break;
        }
    }
    if (inverse)
        inverse_full(l->input, l->output, log_n, l->q, l->psi);
    else
        forward_full(l->input, l->output, log_n, l->q, l->psi);
    powers = powers_of(l->psi, l->q, 2 * n);
    scratch_formula(l, powers);
    free(powers);
    return 0;
}

long long unsigned core_ref_q(int slot)
{
    return limbs[slot].q;
}

long long unsigned core_ref_psi(int slot)
{
    return limbs[slot].psi;
}

long long unsigned core_ref_input(int slot, int index)
{
    return limbs[slot].input[index];
}

long long unsigned core_ref_output(int slot, int index)
{
    return limbs[slot].output[index];
}

long long unsigned core_ref_scratch(int slot, int index)
{
    return limbs[slot].scratch[index];
}

/* setup's tables: T_lo, T_hi, the factor copy of T_hi and the constants */
long long unsigned core_ref_table(int slot, int kind, int index)
{
    struct limb *l = &limbs[slot];
    uint64_t q = l->q;
    int h = (l->log_n + 2) / 2;
    uint64_t r_mod = (uint64_t)(((u128)1 << R_BITS) % q);
    uint64_t value;

    switch (kind) {
    case KIND_LO:
        return mul_mod(pow_mod(l->psi, (uint64_t)index, q), r_mod, q);
    case KIND_HI_TW:
    case KIND_HI_FAC:
        value = mul_mod(pow_mod(l->psi, (uint64_t)index << h, q), r_mod, q);
        if (kind == KIND_HI_FAC && l->inverse)
            value = mul_mod(value, inv_mod((1ULL << l->log_n) % q, q), q);
        return value;
    default:
        if (index == 0)
            return q;
        {
            uint64_t inv = 1;

            /* Newton iteration for q^-1 mod 2^64 */
            for (int i = 0; i < 7; i++)
                inv *= 2 - q * inv;
            return (0 - inv) & ((1ULL << R_BITS) - 1);
        }
    }
}

int core_ref_table_size(int slot, int kind)
{
    int log_n = limbs[slot].log_n;
    int h = (log_n + 2) / 2;

    if (kind == KIND_LO)
        return 1 << h;
    if (kind == KIND_CONST)
        return 2;
    return 1 << (log_n + 1 - h);
}

/* the fast reference against direct sums, and the two passes of the
   memory format against the full transform */
int core_ref_selftest(void)
{
    int errors = 0;

    for (int log_n = 10; log_n <= 11; log_n++) {
        unsigned n = 1u << log_n;
        unsigned n1 = 1u << ((log_n + 1) / 2);
        unsigned n2 = n / n1;
        uint64_t *direct = (uint64_t *)malloc(n * sizeof(uint64_t));
        uint64_t *back = (uint64_t *)malloc(n * sizeof(uint64_t));

        for (int inverse = 0; inverse < 2; inverse++) {
            struct limb *l = &limbs[SLOTS - 1];
            uint64_t q, psi, mask = 2ULL * n - 1;
            uint64_t *powers;

            core_ref_limb(SLOTS - 1, log_n, inverse, Q_RANDOM, PAT_RANDOM, 99 + log_n);
            q = l->q;
            psi = l->psi;
            powers = powers_of(psi, q, 2 * n);
            if (!inverse) {
                forward_direct(l->input, direct, log_n, q, psi);
                for (unsigned k = 0; k < n; k++)
                    errors += direct[k] != l->output[k];
                inverse_full(l->output, back, log_n, q, psi);
                for (unsigned i = 0; i < n; i++)
                    errors += back[i] != l->input[i];
                /* pass 2: a[k1 + N1 k2] = sum over i2 of c[k1, i2] psi^(2 N1 k2 i2) */
                for (unsigned k1 = 0; k1 < n1; k1++)
                    for (unsigned k2 = 0; k2 < n2; k2++) {
                        uint64_t s = 0;

                        for (unsigned i2 = 0; i2 < n2; i2++)
                            s = (s + mul_mod(l->scratch[i2 * n1 + k1],
                                             powers[(2ULL * n1 * k2 * i2) & mask], q)) % q;
                        errors += s != l->output[k1 + n1 * k2];
                    }
            } else {
                forward_direct(l->output, direct, log_n, q, psi);
                for (unsigned k = 0; k < n; k++)
                    errors += direct[k] != l->input[k];
                /* pass 2: a[N2 i1 + i2] = sum over k1 of d[k1, i2] psi^(-N2 (2k1+1) i1) */
                for (unsigned i1 = 0; i1 < n1; i1++)
                    for (unsigned i2 = 0; i2 < n2; i2++) {
                        uint64_t s = 0;

                        for (unsigned k1 = 0; k1 < n1; k1++) {
                            uint64_t e = ((uint64_t)n2 * (2 * k1 + 1) * i1) & mask;
                            s = (s + mul_mod(l->scratch[k1 * n2 + i2], powers[(2 * n - e) & mask],
                                             q)) % q;
                        }
                        errors += s != l->output[n2 * i1 + i2];
                    }
            }
            free(powers);
        }
        free(direct);
        free(back);
    }
    if (errors)
        fprintf(stderr, "core_ref_selftest: %d mismatches\n", errors);
    return errors;
}

#ifdef __cplusplus
}
#endif
