/* The CRT here is the direct sum, on purpose not the mixed-radix method of the design. */
#include <openssl/bn.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_L 24
#define MAX_TILES 16
#define MAX_COEF (MAX_TILES * 256)
#define MAX_WORDS 14
#define MASK36 ((1ULL << 36) - 1)
#define PRIME_SHIFT 17

static uint64_t rng_state;

static int lvl;
static int lmax;
static int tiles;
static int sgn;
static int words;
static int qbits;
static int neg_count;
static uint64_t q[MAX_L];
static uint64_t res[MAX_COEF][MAX_L];
static uint64_t out_word[MAX_COEF][MAX_WORDS];
static uint64_t qbig_limb[MAX_L];
static uint64_t half_limb[MAX_L];
static uint64_t *cram;
static int cram_depth;

static uint64_t rng_next(void)
{
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 0x2545F4914F6CDD1DULL;
}

static uint64_t rng_below(uint64_t n)
{
    return rng_next() % n;
}

static uint64_t mul_mod(uint64_t a, uint64_t b, uint64_t m)
{
    return (uint64_t)((unsigned __int128)a * b % m);
}

static uint64_t pow_mod(uint64_t a, uint64_t e, uint64_t m)
{
    uint64_t r = 1;
    a %= m;
    while (e) {
        if (e & 1)
            r = mul_mod(r, a, m);
        a = mul_mod(a, a, m);
        e >>= 1;
    }
    return r;
}

/* deterministic Miller-Rabin for 64-bit values */
static int is_prime(uint64_t n)
{
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
    uint64_t d = n - 1;
    int s = 0;
    if (n < 2)
        return 0;
    for (int i = 0; i < 12; i++) {
        if (n == bases[i])
            return 1;
        if (n % bases[i] == 0)
            return 0;
    }
    while ((d & 1) == 0) {
        d >>= 1;
        s++;
    }
    for (int i = 0; i < 12; i++) {
        uint64_t x = pow_mod(bases[i], d, n);
        if (x == 1 || x == n - 1)
            continue;
        int composite = 1;
        for (int r = 1; r < s; r++) {
            x = mul_mod(x, x, n);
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

static int bit_length(uint64_t v)
{
    int n = 0;
    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

static int already_used(uint64_t cand, int count)
{
    for (int i = 0; i < count; i++)
        if (q[i] == cand)
            return 1;
    return 0;
}

/* a prime q = k 2^17 + 1 with k in [k_lo, k_hi], not yet in q[0..count) */
static uint64_t pick_prime(uint64_t k_lo, uint64_t k_hi, int count)
{
    uint64_t span = k_hi - k_lo + 1;
    if (span <= 4096) {
        /* small range: walk it from a random start */
        uint64_t first = rng_below(span);
        for (uint64_t n = 0; n < span; n++) {
            uint64_t cand = ((k_lo + (first + n) % span) << PRIME_SHIFT) + 1;
            if (cand < (1ULL << 36) && is_prime(cand) && !already_used(cand, count))
                return cand;
        }
        return 0;
    }
    for (int tries = 0; tries < 200000; tries++) {
        uint64_t cand = ((k_lo + rng_below(span)) << PRIME_SHIFT) + 1;
        if (cand < (1ULL << 36) && is_prime(cand) && !already_used(cand, count))
            return cand;
    }
    return 0;
}

/* near 2^36, or small (from 2^18, up to 2^27 once those run out) */
static uint64_t pick_kind(int small, int count)
{
    if (small) {
        uint64_t cand = pick_prime(2, 63, count);
        return cand ? cand : pick_prime(64, 1023, count);
    }
    return pick_prime(1ULL << 18, (1ULL << 19) - 1, count);
}

/* a prime of exactly the given bit length */
static uint64_t pick_bits(int bits, int count)
{
    uint64_t lo = ((1ULL << (bits - 1)) + (1ULL << PRIME_SHIFT) - 1) >> PRIME_SHIFT;
    uint64_t hi = ((1ULL << bits) - 2) >> PRIME_SHIFT;
    if (bits > 36 || bits < 19 || lo > hi)
        return 0;
    return pick_prime(lo, hi, count);
}

static int product_bits(int count, uint64_t extra)
{
    BN_CTX *ctx = BN_CTX_new();
    BIGNUM *p = BN_new();
    BIGNUM *t = BN_new();
    int bits;
    BN_one(p);
    for (int i = 0; i < count; i++) {
        BN_set_word(t, q[i]);
        BN_mul(p, p, t, ctx);
    }
    if (extra) {
        BN_set_word(t, extra);
        BN_mul(p, p, t, ctx);
    }
    bits = BN_num_bits(p);
    BN_free(t);
    BN_free(p);
    BN_CTX_free(ctx);
    return bits;
}

static uint64_t pick_in_bits(int lo, int hi, int count)
{
    int bits = lo + (int)rng_below((uint64_t)(hi - lo + 1));
    return pick_bits(bits, count);
}

/* the first L-1 moduli spread over the budget, the last one hits it exactly */
static int choose_for_target(int target)
{
    for (int attempt = 0; attempt < 200; attempt++) {
        int ok = 1;
        for (int i = 0; i < lvl - 1 && ok; i++) {
            int left = lvl - i;
            int budget = target - product_bits(i, 0);
            int lo = budget - 35 * (left - 1);
            int hi = budget - 20 * (left - 1);
            lo = lo < 19 ? 19 : lo;
            hi = hi > 36 ? 36 : hi;
            if (lo > hi) {
                ok = 0;
                break;
            }
            /* lean to both ends so that small and large moduli mix */
            if (rng_next() & 1)
                hi = lo + (hi - lo) / 3;
            else
                lo = hi - (hi - lo) / 3;
            q[i] = pick_in_bits(lo, hi, i);
            ok = q[i] != 0;
        }
        if (!ok)
            continue;
        int base = product_bits(lvl - 1, 0);
        for (int bits = target - base; bits <= target - base + 1; bits++) {
            for (int tries = 0; tries < 40; tries++) {
                uint64_t cand = pick_bits(bits, lvl - 1);
                if (cand && product_bits(lvl - 1, cand) == target) {
                    q[lvl - 1] = cand;
                    return 0;
                }
            }
        }
    }
    return -1;
}

/*
 * mix 0: every modulus near 2^36; 1: near 2^36 and small ones in random
 * order; 2: every modulus small. A positive target sets the bit length of Q.
 */
static int choose_moduli(int mix, int target)
{
    if (target)
        return choose_for_target(target);
    for (int i = 0; i < lvl; i++) {
        int small = (mix == 2) || (mix == 1 && (rng_next() & 1));
        if (mix == 1 && lvl >= 2 && i < 2)
            small = i;
        q[i] = pick_kind(small, i);
        if (q[i] == 0)
            return -1;
    }
    if (mix == 1 && lvl >= 3) {
        for (int i = lvl - 1; i > 0; i--) {
            int j = (int)rng_below((uint64_t)i + 1);
            uint64_t t = q[i];
            q[i] = q[j];
            q[j] = t;
        }
    }
    return 0;
}

static void put_limbs(const BIGNUM *v, uint64_t *limbs, int count)
{
    BIGNUM *t = BN_dup(v);
    BIGNUM *low = BN_new();
    for (int k = 0; k < count; k++) {
        BN_copy(low, t);
        BN_mask_bits(low, 36);
        limbs[k] = BN_get_word(low);
        BN_rshift(t, t, 36);
    }
    BN_free(low);
    BN_free(t);
}

static uint64_t neg_inverse36(uint64_t v)
{
    uint64_t inv = v;
    for (int i = 0; i < 6; i++)
        inv *= 2 - v * inv;
    return (0 - inv) & MASK36;
}

static uint64_t k_value(uint64_t v)
{
    return v << (37 - bit_length(v));
}

static void build_cram(BN_CTX *ctx)
{
    int inv_base = 16 * lmax;
    int prod_base = 16 * lmax + lmax * (lmax - 1) / 2;
    BIGNUM *a = BN_new();
    BIGNUM *m = BN_new();
    BIGNUM *r = BN_new();
    BIGNUM *p = BN_new();
    uint64_t limbs[MAX_L];

    cram_depth = prod_base + lmax * (lmax + 1) / 2;
    free(cram);
    cram = (uint64_t *)calloc((size_t)cram_depth, sizeof(uint64_t));
    BN_one(p);
    for (int i = 0; i < lvl; i++) {
        uint64_t rmod = (uint64_t)(((unsigned __int128)1 << 36) % q[i]);
        BN_set_word(a, q[i]);
        BN_mul(p, p, a, ctx);
        cram[16 * i + 0] = q[i];
        cram[16 * i + 1] = neg_inverse36(q[i]);
        cram[16 * i + 2] = mul_mod(rmod, rmod, q[i]);
        cram[16 * i + 3] = rmod;
        cram[16 * i + 8] = k_value(q[i]);
        cram[16 * i + 9] = (uint64_t)BN_num_bits(p);
        for (int j = 0; j < i; j++) {
            BN_set_word(a, q[j]);
            BN_set_word(m, q[i]);
            BN_mod_inverse(r, a, m, ctx);
            cram[inv_base + i * (i - 1) / 2 + j] = mul_mod(BN_get_word(r), rmod, q[i]);
        }
        put_limbs(p, limbs, i + 1);
        for (int k = 0; k <= i; k++)
            cram[prod_base + (i + 1) * i / 2 + k] = limbs[k];
    }
    BN_free(a);
    BN_free(m);
    BN_free(r);
    BN_free(p);
}

/* residues of the chosen integer */
static void set_from_integer(int c, const BIGNUM *x, BN_CTX *ctx)
{
    BIGNUM *m = BN_new();
    BIGNUM *r = BN_new();
    for (int i = 0; i < lvl; i++) {
        BN_set_word(m, q[i]);
        BN_mod(r, x, m, ctx);
        res[c][i] = BN_get_word(r);
    }
    BN_free(m);
    BN_free(r);
}

static void special_value(int index, BIGNUM *x, const BIGNUM *qq, BN_CTX *ctx)
{
    switch (index % 14) {
    case 0: BN_zero(x); break;
    case 1: BN_one(x); break;
    case 2: BN_sub(x, qq, BN_value_one()); break; /* -1 */
    case 3: BN_rshift1(x, qq); break; /* (Q-1)/2 */
    case 4: BN_rshift1(x, qq); BN_add_word(x, 1); break; /* (Q+1)/2 */
    case 5: BN_rshift1(x, qq); BN_sub_word(x, 1); break;
    case 6: BN_rshift1(x, qq); BN_add_word(x, 2); break;
    case 7: BN_set_word(x, 2); break;
    case 8: BN_sub(x, qq, BN_value_one()); BN_sub_word(x, 1); break; /* -2 */
    case 9: BN_set_word(x, q[0]); break;
    case 10: BN_set_word(x, q[0]); BN_sub(x, qq, x); break;
    case 11: /* largest power of two below Q */
        BN_zero(x);
        BN_set_bit(x, BN_num_bits(qq) - 1);
        break;
    case 12: /* 2^(64 k) - 1 below Q */
        BN_zero(x);
        BN_set_bit(x, ((BN_num_bits(qq) - 1) / 64) * 64);
        BN_sub_word(x, 1);
        if (BN_is_zero(x))
            BN_set_word(x, 3);
        break;
    default: /* 2^(36 k), a limb boundary */
        BN_zero(x);
        BN_set_bit(x, ((BN_num_bits(qq) - 1) / 36) * 36);
        break;
    }
    if (BN_cmp(x, qq) >= 0)
        BN_mod(x, x, qq, ctx);
}

static int compute_expected(int count, BN_CTX *ctx)
{
    BIGNUM *qq = BN_new();
    BIGNUM *half = BN_new();
    BIGNUM *top = BN_new();
    BIGNUM *coef[MAX_L];
    BIGNUM *x = BN_new();
    BIGNUM *t = BN_new();
    BIGNUM *m = BN_new();
    BIGNUM *r = BN_new();
    unsigned char buf[8 * MAX_WORDS];
    int err = 0;

    BN_one(qq);
    for (int i = 0; i < lvl; i++) {
        BN_set_word(t, q[i]);
        BN_mul(qq, qq, t, ctx);
    }
    qbits = BN_num_bits(qq);
    words = (qbits + 63) / 64;
    BN_add(half, qq, BN_value_one());
    BN_rshift1(half, half);
    put_limbs(qq, qbig_limb, MAX_L);
    put_limbs(half, half_limb, MAX_L);
    BN_zero(top);
    BN_set_bit(top, 64 * words);

    /* c_i = M_i ((M_i)^-1 mod q_i) */
    for (int i = 0; i < lvl; i++) {
        coef[i] = BN_new();
        BN_set_word(m, q[i]);
        BN_div(t, NULL, qq, m, ctx);
        BN_mod_inverse(r, t, m, ctx);
        BN_mul(coef[i], t, r, ctx);
    }

    neg_count = 0;
    for (int c = 0; c < count; c++) {
        BN_zero(x);
        for (int i = 0; i < lvl; i++) {
            BN_set_word(t, res[c][i]);
            BN_mul(t, t, coef[i], ctx);
            BN_add(x, x, t);
        }
        BN_mod(x, x, qq, ctx);
        for (int i = 0; i < lvl; i++) {
            BN_set_word(m, q[i]);
            BN_mod(r, x, m, ctx);
            if (BN_get_word(r) != res[c][i])
                err = 1;
        }
        if (sgn && BN_cmp(x, half) >= 0) {
            BN_sub(x, x, qq);
            BN_add(x, x, top);
            neg_count++;
        }
        memset(buf, 0, sizeof(buf));
        BN_bn2lebinpad(x, buf, 8 * words);
        for (int w = 0; w < words; w++) {
            uint64_t v = 0;
            for (int b = 7; b >= 0; b--)
                v = (v << 8) | buf[8 * w + b];
            out_word[c][w] = v;
        }
    }

    for (int i = 0; i < lvl; i++)
        BN_free(coef[i]);
    BN_free(qq);
    BN_free(half);
    BN_free(top);
    BN_free(x);
    BN_free(t);
    BN_free(m);
    BN_free(r);
    return err ? -1 : 0;
}

#ifdef __cplusplus
extern "C" {
#endif

/* returns W, or -1 when the case cannot be built */
int rm_build(int seed, int level, int level_max, int tile_count, int is_signed, int mix, int target)
{
    BN_CTX *ctx;
    BIGNUM *qq;
    BIGNUM *x;
    BIGNUM *t;
    int count = tile_count * 256;

    if (level < 1 || level > level_max || level_max > MAX_L || tile_count < 1 || tile_count > MAX_TILES)
        return -1;
    rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(unsigned)seed << 20) ^ (uint64_t)level;
    if (rng_state == 0)
        rng_state = 1;
    lvl = level;
    lmax = level_max;
    tiles = tile_count;
    sgn = is_signed;
    memset(q, 0, sizeof(q));
    if (choose_moduli(mix, target) != 0) {
        fprintf(stderr, "recon model: no moduli for L=%d target=%d\n", level, target);
        return -1;
    }

    ctx = BN_CTX_new();
    qq = BN_new();
    x = BN_new();
    t = BN_new();
    BN_one(qq);
    for (int i = 0; i < lvl; i++) {
        BN_set_word(t, q[i]);
        BN_mul(qq, qq, t, ctx);
    }
    for (int c = 0; c < count; c++) {
        if (c < 16 || c % 29 == 7) {
            special_value(c < 16 ? c : c / 29, x, qq, ctx);
            set_from_integer(c, x, ctx);
        } else {
            for (int i = 0; i < lvl; i++)
                res[c][i] = rng_below(q[i]);
        }
    }
    build_cram(ctx);
    int err = compute_expected(count, ctx);
    BN_free(qq);
    BN_free(x);
    BN_free(t);
    BN_CTX_free(ctx);
    if (err) {
        fprintf(stderr, "recon model: CRT sum does not match its residues\n");
        return -1;
    }
    return words;
}

static uint64_t limb_or_zero(const uint64_t *v, int i)
{
    return (i >= 0 && i < lvl) ? v[i] : 0;
}

uint64_t rm_q(int i) { return limb_or_zero(q, i); }

uint64_t rm_qinv(int i) { return (i >= 0 && i < lvl) ? neg_inverse36(q[i]) : 0; }

uint64_t rm_k(int i) { return (i >= 0 && i < lvl) ? k_value(q[i]) : 0; }

uint64_t rm_qbig(int m) { return (m >= 0 && m < MAX_L) ? qbig_limb[m] : 0; }

uint64_t rm_half(int m) { return (m >= 0 && m < MAX_L) ? half_limb[m] : 0; }

uint64_t rm_const(int addr) { return (addr >= 0 && addr < cram_depth) ? cram[addr] : 0; }

uint64_t rm_res(int c, int i) { return (c >= 0 && c < MAX_COEF && i >= 0 && i < lvl) ? res[c][i] : 0; }

uint64_t rm_word(int c, int w) { return (c >= 0 && c < MAX_COEF && w >= 0 && w < words) ? out_word[c][w] : 0; }

int rm_qbits(void) { return qbits; }

int rm_neg_count(void) { return neg_count; }

int rm_small_count(void)
{
    int n = 0;
    for (int i = 0; i < lvl; i++)
        n += q[i] < (1ULL << 30);
    return n;
}

#ifdef __cplusplus
}
#endif
