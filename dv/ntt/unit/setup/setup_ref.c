#include <stdint.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

#define LIMBS 64
#define R_BITS 36
#define MASK36 ((((uint64_t)1) << R_BITS) - 1)

/* faults, as numbered in the testbench */
enum {
    F_NONE,
    F_Q_BIG,
    F_Q_LOW,
    F_Q_TOP,
    F_Q_EVEN,
    F_Q_MOD,
    F_PSI_EQ_Q,
    F_PSI_ONE,
    F_PSI_BIG,
    F_PSI_SQUARE,
    F_PSI_MINUS_ONE,
    F_COMPOSITE,
    F_EVEN_BAD_PSI,
    F_Q_HALF_MOD,
    F_KINDS
};

static uint64_t q_word[LIMBS];
static uint64_t psi_word[LIMBS];
static int job_logn;
static int job_limbs;
static uint64_t rng_state;

static uint64_t rng(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static uint64_t mulmod(uint64_t a, uint64_t b, uint64_t m)
{
    return (uint64_t)(((u128)a * b) % m);
}

static uint64_t powmod(uint64_t a, uint64_t e, uint64_t m)
{
    uint64_t r = 1 % m;
    a %= m;
    while (e) {
        if (e & 1)
            r = mulmod(r, a, m);
        a = mulmod(a, a, m);
        e >>= 1;
    }
    return r;
}

/* deterministic for every modulus below 2^64 */
static int is_prime(uint64_t n)
{
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
    uint64_t d = n - 1;
    int s = 0;
    if (n < 2)
        return 0;
    for (unsigned i = 0; i < sizeof(bases) / sizeof(bases[0]); i++) {
        if (n == bases[i])
            return 1;
        if (n % bases[i] == 0)
            return 0;
    }
    while ((d & 1) == 0) {
        d >>= 1;
        s++;
    }
    for (unsigned i = 0; i < sizeof(bases) / sizeof(bases[0]); i++) {
        uint64_t x = powmod(bases[i], d, n);
        if (x == 1 || x == n - 1)
            continue;
        int composite = 1;
        for (int k = 1; k < s; k++) {
            x = mulmod(x, x, n);
            if (x == n - 1) {
                composite = 0;
                break;
            }
        }
        if (composite)
            return 0;
    }
    return 1;
}

/* a prime q = 1 mod 2N in [lo, hi) */
static uint64_t find_prime(uint64_t two_n, uint64_t lo, uint64_t hi)
{
    for (;;) {
        uint64_t k = lo / two_n + 1 + rng() % ((hi - lo) / two_n - 1);
        uint64_t q = k * two_n + 1;
        if (q < hi && is_prime(q))
            return q;
    }
}

/* psi with psi^N = -1 mod a prime p */
static uint64_t find_root(uint64_t p, uint64_t n)
{
    for (;;) {
        uint64_t g = 2 + rng() % (p - 3);
        uint64_t psi = powmod(g, (p - 1) / (2 * n), p);
        if (powmod(psi, n, p) == p - 1)
            return psi;
    }
}

static uint64_t inverse_mod(uint64_t a, uint64_t m)
{
    __int128 t = 0, new_t = 1, r = m, new_r = a % m;
    while (new_r) {
        __int128 quot = r / new_r, tmp;
        tmp = t - quot * new_t;
        t = new_t;
        new_t = tmp;
        tmp = r - quot * new_r;
        r = new_r;
        new_r = tmp;
    }
    if (t < 0)
        t += m;
    return (uint64_t)t;
}

/* builds a good parameter array; returns 0 on success */
int sref_job(int seed, int logn, int limbs)
{
    uint64_t n = (uint64_t)1 << logn;
    uint64_t two_n = 2 * n;
    rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed * 0x100000001B3ull) ^ (uint64_t)logn << 40;
    if (rng_state == 0)
        rng_state = 1;
    if (limbs < 1 || limbs > LIMBS)
        return 1;
    job_logn = logn;
    job_limbs = limbs;
    for (int l = 0; l < limbs; l++) {
        uint64_t q = find_prime(two_n, (uint64_t)1 << 30, (MASK36 >> 2) * 3);
        q_word[l] = q;
        psi_word[l] = find_root(q, n);
    }
    return 0;
}

/* spoils one limb of the array; returns 0 on success */
int sref_fault(int fault, int limb)
{
    uint64_t n = (uint64_t)1 << job_logn;
    uint64_t two_n = 2 * n;
    if (limb < 0 || limb >= job_limbs || fault < 0 || fault >= F_KINDS)
        return 1;
    uint64_t *q = &q_word[limb];
    uint64_t *psi = &psi_word[limb];
    switch (fault) {
    case F_Q_BIG:
        *q |= (uint64_t)1 << 40;
        break;
    case F_Q_LOW:
        *q = 1;
        break;
    case F_Q_TOP:
        *q = ((uint64_t)1 << R_BITS) + 1;
        break;
    case F_Q_EVEN:
        *q += 1;
        break;
    case F_Q_MOD:
        *q += 2;
        break;
    case F_PSI_EQ_Q:
        *psi = *q;
        break;
    case F_PSI_ONE:
        *psi = 1;
        break;
    case F_PSI_BIG:
        *psi |= (uint64_t)1 << 50;
        break;
    case F_PSI_SQUARE:
        *psi = mulmod(*psi, *psi, *q);
        break;
    case F_PSI_MINUS_ONE:
        *psi = *q - 1;
        break;
    case F_COMPOSITE: {
        /* two primes = 1 mod 2N whose product stays below 2^36, and a root of -1 by CRT */
        if (two_n * two_n * 64 > MASK36)
            return 1;
        uint64_t p1 = find_prime(two_n, two_n, two_n * 8);
        uint64_t p2 = find_prime(two_n, two_n * 8, MASK36 / p1);
        uint64_t r1 = find_root(p1, n), r2 = find_root(p2, n);
        uint64_t c = mulmod((r2 + p2 - r1 % p2) % p2, inverse_mod(p1 % p2, p2), p2);
        *q = p1 * p2;
        *psi = r1 + p1 * c;
        break;
    }
    case F_EVEN_BAD_PSI:
        *q += 1;
        *psi = 0;
        break;
    case F_Q_HALF_MOD:
        *q += n;
        break;
    default:
        break;
    }
    return 0;
}

void sref_param(int limb, uint64_t *q, uint64_t *psi)
{
    *q = q_word[limb];
    *psi = psi_word[limb];
}

void sref_set_param(int limb, uint64_t q, uint64_t psi)
{
    q_word[limb] = q;
    psi_word[limb] = psi;
}

/* the five checks in reporting order; returns the failing check or 0 */
static int limb_check(int l)
{
    uint64_t q = q_word[l], psi = psi_word[l];
    uint64_t n = (uint64_t)1 << job_logn;
    if (q < 3 || q >= ((uint64_t)1 << R_BITS))
        return 1;
    if ((q & 1) == 0)
        return 2;
    if (q % (2 * n) != 1)
        return 3;
    if (psi <= 1 || psi >= q)
        return 4;
    if (powmod(psi, n, q) != q - 1)
        return 5;
    return 0;
}

/* expected outcome of the check phase: 1 when a limb fails */
int sref_expect(int *limb, int *check)
{
    for (int l = 0; l < job_limbs; l++) {
        int c = limb_check(l);
        if (c) {
            *limb = l;
            *check = c;
            return 1;
        }
    }
    *limb = 0;
    *check = 0;
    return 0;
}

/* table sizes: kind 0 LO, 1 HI_TW, 2 HI_FAC, 3 CONST */
int sref_table_size(int logn, int kind)
{
    int h = (logn + 2) / 2;
    if (kind == 0)
        return 1 << h;
    if (kind == 3)
        return 2;
    return 1 << (logn + 1 - h);
}

/* expected table entry of a limb */
uint64_t sref_entry(int limb, int kind, int index, int inverse)
{
    uint64_t q = q_word[limb], psi = psi_word[limb];
    uint64_t r = ((uint64_t)1 << R_BITS) % q;
    uint64_t n = (uint64_t)1 << job_logn;
    int h = (job_logn + 2) / 2;
    if (kind == 3) {
        if (index == 0)
            return q;
        uint64_t qi = inverse_mod(q, (uint64_t)1 << R_BITS);
        return (((uint64_t)1 << R_BITS) - qi) & MASK36;
    }
    uint64_t e = kind == 0 ? (uint64_t)index : (uint64_t)index << h;
    uint64_t v = mulmod(powmod(psi, e, q), r, q);
    if (kind == 2 && inverse)
        v = mulmod(v, inverse_mod(n % q, q), q);
    return v;
}

#ifdef __cplusplus
}
#endif
