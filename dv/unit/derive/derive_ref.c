#include <stdint.h>
#include <string.h>
#include <openssl/bn.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 4
#define LIMBS 32
#define WORDS 1024
#define R_BITS 36
#define MASK36 ((((uint64_t)1) << R_BITS) - 1)

/* fault kinds, as numbered in the testbench */
enum {
    F_NONE,
    F_LOGN_LOW,
    F_LOGN_HIGH,
    F_LVL_ZERO,
    F_LVL_HIGH,
    F_Q_BIG,
    F_Q_LOW,
    F_Q_ONE,
    F_CONG,
    F_Q_EVEN,
    F_PSI_GE,
    F_PSI_BIG,
    F_PSI_ORDER,
    F_DUP,
    F_COMPOSITE,
    F_ROOT_AND_DUP,
    F_DUP_THEN_RANGE,
    F_WIDE
};

struct slot_case {
    int logn, lvl, lmax, lognmax;
    uint64_t q[LIMBS], psi[LIMBS];
    int qbig[LIMBS], psibig[LIMBS];
    int code, limb;
    uint64_t word[WORDS];
    int valid[WORDS];
};

static struct slot_case cases[SLOTS];
static uint64_t rng_state = 1;

static uint64_t rnd(void)
{
    /* xorshift64* */
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 0x2545F4914F6CDD1DULL;
}

static uint64_t rnd_below(uint64_t bound)
{
    return bound ? rnd() % bound : 0;
}

static uint64_t mulmod(uint64_t a, uint64_t b, uint64_t m)
{
    return (uint64_t)(((u128)a * b) % m);
}

static uint64_t powmod(uint64_t b, uint64_t e, uint64_t m)
{
    uint64_t r = 1 % m;

    b %= m;
    while (e) {
        if (e & 1)
            r = mulmod(r, b, m);
        b = mulmod(b, b, m);
        e >>= 1;
    }
    return r;
}

/* inverse by the extended Euclidean algorithm, 0 when there is none */
static uint64_t modinv(uint64_t x, uint64_t m)
{
    __int128 r0 = m, r1 = x % m, s0 = 0, s1 = 1;

    while (r1 != 0) {
        __int128 quot = r0 / r1, t;

        t = r0 - quot * r1;
        r0 = r1;
        r1 = t;
        t = s0 - quot * s1;
        s0 = s1;
        s1 = t;
    }
    if (r0 != 1)
        return 0;
    if (s0 < 0)
        s0 += m;
    return (uint64_t)s0;
}

static int is_prime(uint64_t n)
{
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
    uint64_t d = n - 1;
    int s = 0;

    if (n < 2)
        return 0;
    for (unsigned k = 0; k < sizeof bases / sizeof bases[0]; k++) {
        if (n % bases[k] == 0)
            return n == bases[k];
    }
    while ((d & 1) == 0) {
        d >>= 1;
        s++;
    }
    for (unsigned k = 0; k < sizeof bases / sizeof bases[0]; k++) {
        uint64_t x = powmod(bases[k], d, n);

        if (x == 1 || x == n - 1)
            continue;
        int composite = 1;
        for (int r = 1; r < s; r++) {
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

static int bitlen(uint64_t v)
{
    int n = 0;

    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

static int taken(const uint64_t *list, int count, uint64_t v)
{
    for (int k = 0; k < count; k++) {
        if (list[k] == v)
            return 1;
    }
    return 0;
}

/* a prime q = 1 mod 2N in [k_lo 2N + 1, k_hi 2N + 1], not in the list, or 0 */
static uint64_t find_prime(int logn, uint64_t k_lo, uint64_t k_hi, const uint64_t *list,
                           int count)
{
    uint64_t two_n = (uint64_t)1 << (logn + 1);
    uint64_t span = k_hi - k_lo + 1;
    uint64_t start = rnd_below(span);

    for (uint64_t t = 0; t < span; t++) {
        uint64_t k = k_lo + (start + t) % span;
        uint64_t q = k * two_n + 1;

        if (q <= MASK36 && is_prime(q) && !taken(list, count, q))
            return q;
    }
    return 0;
}

/* near 2^36 or near 2^20, whichever is asked and still free */
static uint64_t pick_prime(int logn, int small, int top, const uint64_t *list, int count)
{
    uint64_t two_n = (uint64_t)1 << (logn + 1);
    uint64_t k_top = (MASK36 - 1) / two_n;
    uint64_t q = 0;

    if (small) {
        uint64_t k_lo = ((uint64_t)1 << 19) / two_n;
        uint64_t k_hi = ((uint64_t)1 << 22) / two_n;

        if (k_lo < 1)
            k_lo = 1;
        if (k_hi < k_lo + 64)
            k_hi = k_lo + 64;
        q = find_prime(logn, k_lo, k_hi, list, count);
    }
    /* the topmost primes have exponents q - 2 with the most bits set */
    if (q == 0 && top) {
        for (uint64_t k = k_top; q == 0 && k > 0; k--) {
            if (is_prime(k * two_n + 1) && !taken(list, count, k * two_n + 1))
                q = k * two_n + 1;
        }
    }
    if (q == 0)
        q = find_prime(logn, k_top - 20000, k_top, list, count);
    return q;
}

/* a primitive 2N-th root of unity modulo the prime q */
static uint64_t pick_root(uint64_t q, int logn)
{
    uint64_t two_n = (uint64_t)1 << (logn + 1);
    uint64_t n = two_n >> 1;

    for (;;) {
        uint64_t g = 2 + rnd_below(q - 3);
        uint64_t x = powmod(g, (q - 1) / two_n, q);

        if (powmod(x, n, q) == q - 1)
            return x;
    }
}

static int cr_depth(int lmax)
{
    return 16 * lmax + lmax * (lmax - 1) / 2 + lmax * (lmax + 1) / 2;
}

/* outcome of the commit checks, in the order of the interface specification */
static void evaluate(struct slot_case *c)
{
    uint64_t two_n, n;

    c->code = 0;
    c->limb = 0;
    if (c->logn < 10 || c->logn > c->lognmax) {
        c->code = 1;
        return;
    }
    if (c->lvl == 0 || c->lvl > c->lmax) {
        c->code = 2;
        return;
    }
    two_n = (uint64_t)1 << (c->logn + 1);
    n = two_n >> 1;
    for (int i = 0; i < c->lvl; i++) {
        uint64_t q = c->q[i], psi = c->psi[i];
        int code = 0;

        if (c->qbig[i] || q > MASK36 || q <= two_n)
            code = 3;
        else if (q % two_n != 1)
            code = 4;
        else if (c->psibig[i] || psi >= q || powmod(psi, n, q) != q - 1)
            code = 5;
        else {
            for (int j = 0; j < i && !code; j++) {
                if (c->q[j] == q)
                    code = 6;
            }
            /* inverses by Fermat's little theorem, as the engine derives them */
            for (int j = 0; j < i && !code; j++) {
                uint64_t a = c->q[j] % q;

                if (mulmod(powmod(a, q - 2, q), a, q) != 1)
                    code = 7;
            }
        }
        if (code) {
            c->code = code;
            c->limb = i;
            return;
        }
    }
}

static void put(struct slot_case *c, int addr, uint64_t value)
{
    c->word[addr] = value;
    c->valid[addr] = 1;
}

static uint64_t to_mont(uint64_t x, uint64_t q)
{
    return (uint64_t)((((u128)x) << R_BITS) % q);
}

/* every constant word for limbs below L_s, by methods of its own */
static void expect_words(struct slot_case *c)
{
    int lo = (c->lognmax + 1) / 2;
    int inv_base = 16 * c->lmax;
    int prod_base = inv_base + c->lmax * (c->lmax - 1) / 2;
    uint64_t n = (uint64_t)1 << c->logn;
    BN_CTX *ctx = BN_CTX_new();
    BIGNUM *prod = BN_new(), *factor = BN_new(), *limb = BN_new();

    memset(c->valid, 0, sizeof c->valid);
    BN_one(prod);
    for (int i = 0; i < c->lvl; i++) {
        uint64_t q = c->q[i];
        uint64_t psi_inv = modinv(c->psi[i], q);
        uint64_t ninv = modinv(n % q, q);
        uint64_t psi_lo = powmod(psi_inv, (uint64_t)1 << lo, q);
        uint64_t last = mulmod(powmod(psi_inv, n / 2, q), ninv, q);
        int base = 16 * i;

        put(c, base + 0, q);
        put(c, base + 1, (((uint64_t)1 << R_BITS) - modinv(q, (uint64_t)1 << R_BITS)) & MASK36);
        put(c, base + 2, (uint64_t)((((u128)1) << (2 * R_BITS)) % q));
        put(c, base + 3, (uint64_t)((((u128)1) << R_BITS) % q));
        put(c, base + 4, to_mont(psi_inv, q));
        put(c, base + 5, to_mont(psi_lo, q));
        put(c, base + 6, to_mont(ninv, q));
        put(c, base + 7, to_mont(last, q));
        put(c, base + 8, q << (37 - bitlen(q)));

        BN_set_word(factor, q);
        BN_mul(prod, prod, factor, ctx);
        put(c, base + 9, (uint64_t)BN_num_bits(prod));
        for (int k = 0; k <= i; k++) {
            BN_rshift(limb, prod, R_BITS * k);
            BN_mask_bits(limb, R_BITS);
            put(c, prod_base + (i + 1) * i / 2 + k, BN_get_word(limb));
        }
        for (int j = 0; j < i; j++)
            put(c, inv_base + i * (i - 1) / 2 + j, to_mont(modinv(c->q[j] % q, q), q));
    }
    BN_free(prod);
    BN_free(factor);
    BN_free(limb);
    BN_CTX_free(ctx);
}

/* two primes p = 1 mod 2N whose product is below 2^36, and a root built by the CRT */
static int make_composite(struct slot_case *c, int f)
{
    uint64_t two_n = (uint64_t)1 << (c->logn + 1);
    uint64_t primes[8];
    int count = 0;

    for (uint64_t k = 1; count < 8 && k < 4096; k++) {
        uint64_t p = k * two_n + 1;

        if (is_prime(p))
            primes[count++] = p;
    }
    for (int a = 0; a < count; a++) {
        for (int b = a + 1; b < count; b++) {
            uint64_t p1 = primes[a], p2 = primes[b];
            uint64_t m = p1 * p2;

            if ((u128)p1 * p2 > MASK36 || taken(c->q, c->lvl, m))
                continue;
            uint64_t x1 = pick_root(p1, c->logn), x2 = pick_root(p2, c->logn);
            uint64_t t = mulmod((x2 + p2 - x1 % p2) % p2, modinv(p1 % p2, p2), p2);

            c->q[f] = m;
            c->psi[f] = x1 + p1 * t;
            evaluate(c);
            if (c->code == 7 && c->limb == f)
                return 1;
        }
    }
    return 0;
}

/*
 * Builds the shadow of one slot: lvl limbs of random NTT-friendly primes for log N, and applies
 * one fault at limb f. The log N and L_s given to the engine are returned through the case.
 * Returns 0 when the fault cannot be built for these sizes.
 */
int dref_build(int slot, int seed, int fault, int logn, int lvl, int lmax, int lognmax, int f)
{
    struct slot_case *c = &cases[slot & 3];
    int limbs = lvl;
    int ok = 1;

    rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(unsigned)seed * 0x100000001B3ULL);
    if (rng_state == 0)
        rng_state = 1;
    memset(c, 0, sizeof *c);
    c->logn = logn;
    c->lvl = lvl;
    c->lmax = lmax;
    c->lognmax = lognmax;
    if (limbs > lmax)
        limbs = lmax;
    for (int i = 0; i < limbs; i++) {
        c->q[i] = pick_prime(logn, fault != F_WIDE && (rnd() & 1), fault == F_WIDE, c->q, i);
        c->psi[i] = pick_root(c->q[i], logn);
    }

    /* faults that copy an earlier limb need one, and the last needs two limbs above it */
    int first = (fault == F_DUP || fault == F_COMPOSITE || fault == F_ROOT_AND_DUP
                 || fault == F_DUP_THEN_RANGE);
    int above = (fault == F_DUP_THEN_RANGE) ? 2 : 0;

    if (limbs < 1 || f < first || f + above >= limbs)
        return 0;

    switch (fault) {
    case F_LOGN_LOW:
        c->logn = 9;
        break;
    case F_LOGN_HIGH:
        c->logn = lognmax + 1;
        break;
    case F_LVL_ZERO:
        c->lvl = 0;
        break;
    case F_LVL_HIGH:
        c->lvl = lmax + 1;
        break;
    case F_Q_BIG:
        c->qbig[f] = 1;
        break;
    case F_Q_LOW:
        c->q[f] = (uint64_t)1 << (logn + 1);
        break;
    case F_Q_ONE:
        c->q[f] = 1;
        break;
    case F_CONG: {
        /* a prime that is 1 mod N but not 1 mod 2N */
        uint64_t n = (uint64_t)1 << logn;
        uint64_t k = (MASK36 >> logn) - 1 - 2 * rnd_below(1000);

        k |= 1;
        while (!is_prime(k * n + 1) || taken(c->q, limbs, k * n + 1))
            k -= 2;
        c->q[f] = k * n + 1;
        break;
    }
    case F_Q_EVEN:
        c->q[f] = c->q[f] + 1;
        break;
    case F_PSI_GE:
        c->psi[f] = c->q[f] + (c->q[f] < MASK36 - 2 ? rnd_below(3) : 0);
        break;
    case F_PSI_BIG:
        c->psibig[f] = 1;
        break;
    case F_PSI_ORDER:
        /* a primitive N-th root: psi^N = 1 */
        c->psi[f] = mulmod(c->psi[f], c->psi[f], c->q[f]);
        break;
    case F_DUP:
        c->q[f] = c->q[f - 1];
        c->psi[f] = c->psi[f - 1];
        break;
    case F_COMPOSITE:
        ok = make_composite(c, f);
        break;
    case F_ROOT_AND_DUP:
        c->q[f] = c->q[0];
        c->psi[f] = c->q[0];
        break;
    case F_DUP_THEN_RANGE:
        c->q[f] = c->q[f - 1];
        c->psi[f] = c->psi[f - 1];
        c->qbig[f + 1] = 1;
        c->q[f + 2] = 3;
        break;
    default:
        break;
    }
    evaluate(c);
    if (c->code == 0)
        expect_words(c);
    else
        memset(c->valid, 0, sizeof c->valid);
    return ok;
}

int dref_logn(int slot)
{
    return cases[slot & 3].logn;
}

int dref_lvl(int slot)
{
    return cases[slot & 3].lvl;
}

void dref_shadow(int slot, int limb, uint64_t *q, int *qbig, uint64_t *psi, int *psibig)
{
    const struct slot_case *c = &cases[slot & 3];

    *q = c->q[limb] & MASK36;
    *qbig = c->qbig[limb];
    *psi = c->psi[limb] & MASK36;
    *psibig = c->psibig[limb];
}

int dref_code(int slot)
{
    return cases[slot & 3].code;
}

int dref_limb(int slot)
{
    return cases[slot & 3].limb;
}

/* 1 and the value when the word must be written */
int dref_word(int slot, int addr, uint64_t *value)
{
    const struct slot_case *c = &cases[slot & 3];

    if (addr < 0 || addr >= WORDS || !c->valid[addr])
        return 0;
    *value = c->word[addr];
    return 1;
}

/* 1 when the address belongs to a limb below lvl in the layout */
int dref_in_layout(int lmax, int lvl, int addr)
{
    int inv_base = 16 * lmax;
    int prod_base = inv_base + lmax * (lmax - 1) / 2;

    if (lvl > lmax)
        lvl = lmax;
    if (addr < inv_base)
        return (addr >> 4) < lvl && (addr & 15) <= 9;
    if (addr < prod_base)
        return addr - inv_base < lvl * (lvl - 1) / 2;
    if (addr < cr_depth(lmax))
        return addr - prod_base < lvl * (lvl + 1) / 2;
    return 0;
}

int dref_depth(int lmax)
{
    return cr_depth(lmax);
}

#ifdef __cplusplus
}
#endif
