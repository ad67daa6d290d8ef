#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

#define LIMBS 32
#define VECTORS 1024
#define R_BITS 36
#define R_MASK ((1ULL << R_BITS) - 1)

enum { Q_RANDOM, Q_LARGEST, Q_SMALLEST };
enum { SCALE_RANDOM, SCALE_N_INV, SCALE_ONE };
enum { PAT_RANDOM, PAT_ZERO, PAT_QM1, PAT_MIXED };
enum { FIELD_Q, FIELD_QINV, FIELD_SCALE, FIELD_PSI, FIELD_FACTOR };

struct limb {
    int log_n;
    uint64_t q;
    uint64_t psi;
    uint64_t qinv;
    uint64_t factor;
    uint64_t scale;
};

struct vector {
    int used;
    int log_n;
    uint64_t *word;
};

static struct limb limbs[LIMBS];
static struct vector vectors[VECTORS];
static uint64_t rng_state = 1;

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

static uint64_t add_mod(uint64_t a, uint64_t b, uint64_t q)
{
    uint64_t s = a + b;

    return s >= q ? s - q : s;
}

static uint64_t sub_mod(uint64_t a, uint64_t b, uint64_t q)
{
    return a >= b ? a - b : a + q - b;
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
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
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

/* prime q = 1 mod 2N below 2^36 */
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
        int bits = 20 + (int)(rng_next() % 17);

        if (bits <= log_n + 3)
            bits = log_n + 4;
        q = ((rng_next() & ((1ULL << bits) - 1)) / step) * step + 1;
        if (q < step + 1)
            q = step + 1;
    }
    for (; q > step; q -= step)
        if (is_prime(q))
            return q;
    return pick_q(log_n, Q_SMALLEST);
}

/* a primitive 2N-th root: g^((q-1)/2N) with psi^N = -1 */
static uint64_t pick_psi(uint64_t q, int log_n)
{
    uint64_t two_n = 2ULL << log_n;

    for (;;) {
        uint64_t g = 2 + rng_next() % (q - 3);
        uint64_t psi = pow_mod(g, (q - 1) / two_n, q);

        if (pow_mod(psi, two_n >> 1, q) == q - 1)
            return psi;
    }
}

/* -q^-1 mod 2^36 by Newton's iteration */
static uint64_t neg_inv(uint64_t q)
{
    uint64_t x = q;

    for (int i = 0; i < 6; i++)
        x = x * (2 - q * x);
    return (0 - x) & R_MASK;
}

static uint64_t to_mont(uint64_t a, uint64_t q)
{
    return (uint64_t)((((u128)a) << R_BITS) % q);
}

static unsigned brv(unsigned value, int bits)
{
    unsigned r = 0;

    for (int i = 0; i < bits; i++)
        if (value & (1u << i))
            r |= 1u << (bits - 1 - i);
    return r;
}

/* cyclic transform of length N by root w, natural order in and out */
static void cyclic(uint64_t *a, int log_n, uint64_t w, uint64_t q)
{
    unsigned n = 1u << log_n;

    for (unsigned i = 0; i < n; i++) {
        unsigned j = brv(i, log_n);

        if (j > i) {
            uint64_t t = a[i];

            a[i] = a[j];
            a[j] = t;
        }
    }
    for (unsigned len = 2; len <= n; len <<= 1) {
        uint64_t step = pow_mod(w, n / len, q);

        for (unsigned start = 0; start < n; start += len) {
            uint64_t f = 1;

            for (unsigned k = 0; k < len / 2; k++) {
                uint64_t u = a[start + k];
                uint64_t v = mul_mod(a[start + k + len / 2], f, q);

                a[start + k] = add_mod(u, v, q);
                a[start + k + len / 2] = sub_mod(u, v, q);
                f = mul_mod(f, step, q);
            }
        }
    }
}

/* word k of the result is sum_j a_j psi^((2 brv(k) + 1) j) */
static void forward(const uint64_t *in, uint64_t *out, int log_n, uint64_t q, uint64_t psi)
{
    unsigned n = 1u << log_n;
    uint64_t *b = (uint64_t *)malloc(n * sizeof *b);
    uint64_t f = 1;

    for (unsigned j = 0; j < n; j++) {
        b[j] = mul_mod(in[j], f, q);
        f = mul_mod(f, psi, q);
    }
    cyclic(b, log_n, mul_mod(psi, psi, q), q);
    for (unsigned k = 0; k < n; k++)
        out[k] = b[brv(k, log_n)];
    free(b);
}

/* N times the inverse of forward(), then times factor */
static void inverse(const uint64_t *in, uint64_t *out, int log_n, uint64_t q, uint64_t psi,
                    uint64_t factor)
{
    unsigned n = 1u << log_n;
    uint64_t *b = (uint64_t *)malloc(n * sizeof *b);
    uint64_t psi_inv = pow_mod(psi, 2 * (uint64_t)n - 1, q);
    uint64_t f = factor % q;

    for (unsigned m = 0; m < n; m++)
        b[m] = in[brv(m, log_n)];
    cyclic(b, log_n, mul_mod(psi_inv, psi_inv, q), q);
    for (unsigned j = 0; j < n; j++) {
        out[j] = mul_mod(b[j], f, q);
        f = mul_mod(f, psi_inv, q);
    }
    free(b);
}

int xf_ref_limb(int lid, int log_n, int qsel, int scale_kind, int seed)
{
    struct limb *l;

    if (lid < 0 || lid >= LIMBS || log_n < 1 || log_n > 20)
        return -1;
    l = &limbs[lid];
    rng_state = (uint64_t)seed * 0x100000001b3ULL + (uint64_t)lid * 7919 + 1;
    l->log_n = log_n;
    l->q = pick_q(log_n, qsel);
    l->psi = pick_psi(l->q, log_n);
    l->qinv = neg_inv(l->q);
    if (scale_kind == SCALE_N_INV)
        l->factor = pow_mod(1ULL << log_n, l->q - 2, l->q);
    else if (scale_kind == SCALE_ONE)
        l->factor = 1;
    else
        l->factor = 1 + rng_next() % (l->q - 1);
    l->scale = to_mont(l->factor, l->q);
    return 0;
}

long long unsigned xf_ref_field(int lid, int field)
{
    const struct limb *l = &limbs[lid & (LIMBS - 1)];

    switch (field) {
    case FIELD_Q:
        return l->q;
    case FIELD_QINV:
        return l->qinv;
    case FIELD_SCALE:
        return l->scale;
    case FIELD_PSI:
        return l->psi;
    default:
        return l->factor;
    }
}

/* lo[e] = psi^e R and hi[h] = psi^(512 h) R */
long long unsigned xf_ref_table(int lid, int hi, int idx)
{
    const struct limb *l = &limbs[lid & (LIMBS - 1)];
    uint64_t e = hi ? 512ULL * (uint64_t)idx : (uint64_t)idx;

    return to_mont(pow_mod(l->psi, e, l->q), l->q);
}

int xf_ref_vec_new(int log_n)
{
    for (int h = 0; h < VECTORS; h++) {
        if (!vectors[h].used) {
            vectors[h].used = 1;
            vectors[h].log_n = log_n;
            vectors[h].word = (uint64_t *)calloc(1u << log_n, sizeof(uint64_t));
            return h;
        }
    }
    fprintf(stderr, "xform_ref: out of vectors\n");
    return -1;
}

void xf_ref_vec_free(int h)
{
    if (h < 0 || h >= VECTORS || !vectors[h].used)
        return;
    free(vectors[h].word);
    vectors[h].used = 0;
    vectors[h].word = NULL;
}

void xf_ref_vec_fill(int h, int lid, int pattern, int seed)
{
    struct vector *v = &vectors[h];
    uint64_t q = limbs[lid & (LIMBS - 1)].q;
    unsigned n = 1u << v->log_n;

    rng_state = (uint64_t)seed * 0x9e3779b97f4a7c15ULL + (uint64_t)h + 17;
    for (unsigned j = 0; j < n; j++) {
        uint64_t r = rng_next();

        switch (pattern) {
        case PAT_ZERO:
            v->word[j] = 0;
            break;
        case PAT_QM1:
            v->word[j] = q - 1;
            break;
        case PAT_MIXED:
            v->word[j] = (r & 3) == 0 ? 0 : (r & 3) == 1 ? q - 1 : (r >> 8) % q;
            break;
        default:
            v->word[j] = r % q;
        }
    }
}

long long unsigned xf_ref_vec_get(int h, int idx)
{
    return vectors[h].word[idx];
}

void xf_ref_vec_set(int h, int idx, long long unsigned value)
{
    vectors[h].word[idx] = value;
}

/* result of one transform command; the scale applies to an inverse only */
int xf_ref_run(int h_in, int lid, int inverse_dir, int scale_en)
{
    const struct limb *l = &limbs[lid & (LIMBS - 1)];
    int log_n = vectors[h_in].log_n;
    int h_out = xf_ref_vec_new(log_n);

    if (h_out < 0)
        return -1;
    if (!inverse_dir)
        forward(vectors[h_in].word, vectors[h_out].word, log_n, l->q, l->psi);
    else
        inverse(vectors[h_in].word, vectors[h_out].word, log_n, l->q, l->psi,
                scale_en ? l->factor : 1);
    return h_out;
}

/* the fast transforms against the definition at N = 2^10 and 2^11, and the round trip */
int xf_ref_selftest(void)
{
    int errors = 0;

    for (int log_n = 10; log_n <= 11; log_n++) {
        unsigned n = 1u << log_n;
        uint64_t *a = (uint64_t *)malloc(n * sizeof *a);
        uint64_t *fa = (uint64_t *)malloc(n * sizeof *fa);
        uint64_t *back = (uint64_t *)malloc(n * sizeof *back);
        struct limb *l = &limbs[0];

        xf_ref_limb(0, log_n, log_n == 10 ? Q_RANDOM : Q_LARGEST, SCALE_RANDOM, 99 + log_n);
        if ((((u128)l->q * ((0 - l->qinv) & R_MASK)) & R_MASK) != 1)
            errors++;
        for (unsigned j = 0; j < n; j++)
            a[j] = rng_next() % l->q;
        forward(a, fa, log_n, l->q, l->psi);
        for (unsigned k = 0; k < n; k++) {
            uint64_t root = pow_mod(l->psi, 2ULL * brv(k, log_n) + 1, l->q);
            uint64_t sum = 0;
            uint64_t f = 1;

            for (unsigned j = 0; j < n; j++) {
                sum = add_mod(sum, mul_mod(a[j], f, l->q), l->q);
                f = mul_mod(f, root, l->q);
            }
            if (sum != fa[k])
                errors++;
        }
        inverse(fa, back, log_n, l->q, l->psi, pow_mod(n, l->q - 2, l->q));
        for (unsigned j = 0; j < n; j++)
            if (back[j] != a[j])
                errors++;
        free(a);
        free(fa);
        free(back);
    }
    if (errors)
        fprintf(stderr, "xform_ref: self test found %d errors\n", errors);
    return errors;
}

#ifdef __cplusplus
}
#endif
