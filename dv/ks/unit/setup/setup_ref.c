#include <stdint.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

#define ENTRIES_MAX 40
#define R_BITS 36
#define MASK36 ((((uint64_t)1) << R_BITS) - 1)
#define LID_P 24

/* faults, as numbered in the testbench */
enum {
    F_NONE,
    F_Q_BIG,
    F_Q_LOW,
    F_Q_TOP,
    F_Q_EVEN,
    F_Q_MOD,
    F_Q_HALF_MOD,
    F_PSI_EQ_Q,
    F_PSI_ONE,
    F_PSI_ZERO,
    F_PSI_BIG,
    F_PSI_SQUARE,
    F_PSI_MINUS_ONE,
    F_COMPOSITE,
    F_KINDS
};

/* checks, as numbered by the specification */
enum { C_NONE, C_Q_RANGE, C_Q_EVEN, C_Q_MOD, C_PSI_RANGE, C_PSI_ORDER, C_DISTINCT, C_INVERSE };

/* record fields */
enum { R_Q, R_QINV, R_QINV40, R_SCALE, R_C1, R_C2 };

static uint64_t q_word[ENTRIES_MAX];
static uint64_t psi_word[ENTRIES_MAX];
static int job_logn, job_l, job_kl, job_k, job_alpha;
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

/* deterministic for every n below 2^64 */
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

/* inverse by the extended Euclidean algorithm, 0 when there is none */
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
    if (r != 1)
        return 0;
    if (t < 0)
        t += m;
    return (uint64_t)t;
}

/* a prime 1 mod step in [lo, hi), none of the first 'count' entries */
static uint64_t find_prime(uint64_t step, uint64_t lo, uint64_t hi, int count)
{
    for (;;) {
        uint64_t span = (hi - lo) / step;
        uint64_t q = (lo / step + 1 + rng() % (span - 1)) * step + 1;
        int used = 0;
        for (int n = 0; n < count; n++)
            used |= (q_word[n] == q);
        if (q < hi && !used && is_prime(q))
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

static int entries(void)
{
    return job_kl + job_k;
}

/* builds a good parameter array of KL + K entries; the unused ones hold junk when
   junk is set. Returns 0 on success */
int sref_job(int seed, int logn, int l, int kl, int k, int alpha, int junk)
{
    uint64_t n = (uint64_t)1 << logn;
    rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed * 0x100000001B3ull);
    if (rng_state == 0)
        rng_state = 1;
    if (l < 1 || kl < l || k < 1 || alpha < 1 || kl + k > ENTRIES_MAX || logn < 10 || logn > 16)
        return 1;
    job_logn = logn;
    job_l = l;
    job_kl = kl;
    job_k = k;
    job_alpha = alpha;
    for (int e = 0; e < ENTRIES_MAX; e++) {
        q_word[e] = 0;
        psi_word[e] = 0;
    }
    for (int e = 0; e < entries(); e++) {
        /* mostly full-size moduli, some far smaller */
        int bits = (rng() % 4 == 0) ? 26 + (int)(rng() % 10) : 36;
        uint64_t hi = ((uint64_t)1 << bits) - 1;
        uint64_t lo = hi >> 2;
        if (lo < ((uint64_t)1 << 18))
            lo = (uint64_t)1 << 18;
        q_word[e] = find_prime((uint64_t)1 << 17, lo, hi, e);
        psi_word[e] = find_root(q_word[e], n);
    }
    if (junk) {
        for (int e = l; e < kl; e++) {
            q_word[e] = rng();
            psi_word[e] = rng();
        }
    }
    return 0;
}

/* spoils one entry; returns 0 on success */
int sref_fault(int fault, int entry)
{
    uint64_t n = (uint64_t)1 << job_logn;
    uint64_t two_n = 2 * n;
    if (entry < 0 || entry >= entries() || fault < 0 || fault >= F_KINDS)
        return 1;
    uint64_t *q = &q_word[entry];
    uint64_t *psi = &psi_word[entry];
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
    case F_Q_HALF_MOD:
        *q += n;
        break;
    case F_PSI_EQ_Q:
        *psi = *q;
        break;
    case F_PSI_ONE:
        *psi = 1;
        break;
    case F_PSI_ZERO:
        *psi = 0;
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
        /* two primes 1 mod 2N whose product stays below 2^36, and a root of -1 by the CRT */
        if (two_n * two_n * 64 > MASK36)
            return 1;
        uint64_t p1 = find_prime(two_n, two_n, two_n * 8, 0);
        uint64_t p2 = find_prime(two_n, two_n * 8, MASK36 / p1, 0);
        uint64_t r1 = find_root(p1, n), r2 = find_root(p2, n);
        uint64_t c = mulmod((r2 + p2 - r1 % p2) % p2, inverse_mod(p1 % p2, p2), p2);
        *q = p1 * p2;
        *psi = r1 + p1 * c;
        break;
    }
    default:
        break;
    }
    return 0;
}

/* entry dst takes the modulus and root of entry src */
int sref_copy(int dst, int src)
{
    if (dst < 0 || src < 0 || dst >= entries() || src >= entries())
        return 1;
    q_word[dst] = q_word[src];
    psi_word[dst] = psi_word[src];
    return 0;
}

/* word w of the parameter array; words past its end hold a pattern with high bits */
uint64_t sref_word(int w)
{
    if (w < 0)
        return 0;
    if (w >= 2 * entries())
        return 0xA5A5000000000000ull ^ (uint64_t)w;
    return (w & 1) ? psi_word[w / 2] : q_word[w / 2];
}

int sref_entries(void)
{
    return entries();
}

/* the used entries in order: Q limbs 0 to L-1, then KL to KL+K-1 */
static int used_entry(int pos)
{
    return pos < job_l ? pos : job_kl + pos - job_l;
}

static int lid_entry(int lid)
{
    return lid < LID_P ? lid : job_kl + lid - LID_P;
}

static int entry_check(int e)
{
    uint64_t q = q_word[e], psi = psi_word[e];
    uint64_t n = (uint64_t)1 << job_logn;
    if (q < 3 || q >= ((uint64_t)1 << R_BITS))
        return C_Q_RANGE;
    if ((q & 1) == 0)
        return C_Q_EVEN;
    if (q % (2 * n) != 1)
        return C_Q_MOD;
    if (psi <= 1 || psi >= q)
        return C_PSI_RANGE;
    if (powmod(psi, n, q) != q - 1)
        return C_PSI_ORDER;
    return C_NONE;
}

static int digit_lo(int j)
{
    return j * job_alpha;
}

static int digit_cnt(int j)
{
    int rest = job_l - digit_lo(j);
    return rest < job_alpha ? rest : job_alpha;
}

static int dnum(void)
{
    return (job_l + job_alpha - 1) / job_alpha;
}

static int digit_of(int i)
{
    return i / job_alpha;
}

/* D̂_(j,i) mod t */
static uint64_t dhat_mod(int j, int i, uint64_t t)
{
    uint64_t x = 1 % t;
    for (int s = digit_lo(j); s < digit_lo(j) + digit_cnt(j); s++)
        if (s != i)
            x = mulmod(x, q_word[s] % t, t);
    return x;
}

/* P̂_k mod t, or P mod t when k is negative */
static uint64_t phat_mod(int k, uint64_t t)
{
    uint64_t x = 1 % t;
    for (int kk = 0; kk < job_k; kk++)
        if (kk != k)
            x = mulmod(x, q_word[job_kl + kk] % t, t);
    return x;
}

/* the inverse as the block forms it fails when x^(q-2) x is not 1 */
static int fermat_fails(uint64_t x, uint64_t q)
{
    return mulmod(powmod(x, q - 2, q), x, q) != 1;
}

int sref_expect(int *entry, int *check)
{
    int used = job_l + job_k;
    *entry = 0;
    *check = C_NONE;
    for (int p = 0; p < used; p++) {
        int c = entry_check(used_entry(p));
        if (c) {
            *entry = used_entry(p);
            *check = c;
            return 1;
        }
    }
    for (int b = 0; b < used; b++)
        for (int a = 0; a < b; a++)
            if (q_word[used_entry(a)] == q_word[used_entry(b)]) {
                *entry = used_entry(b);
                *check = C_DISTINCT;
                return 1;
            }
    int low = -1;
    for (int i = 0; i < job_l; i++) {
        uint64_t q = q_word[i];
        if (fermat_fails(dhat_mod(digit_of(i), i, q), q) || fermat_fails(phat_mod(-1, q), q)) {
            low = i;
            break;
        }
    }
    if (low < 0) {
        for (int k = 0; k < job_k; k++) {
            uint64_t p = q_word[job_kl + k];
            if (fermat_fails(phat_mod(k, p), p)) {
                low = job_kl + k;
                break;
            }
        }
    }
    if (low >= 0) {
        *entry = low;
        *check = C_INVERSE;
        return 1;
    }
    return 0;
}

/* record field of a limb id of a passing job */
uint64_t sref_record(int lid, int field)
{
    int e = lid_entry(lid);
    uint64_t q = q_word[e];
    uint64_t n = (uint64_t)1 << job_logn;
    uint64_t r = ((uint64_t)1 << R_BITS) % q;
    uint64_t r2 = mulmod(r, r, q);
    uint64_t ninv = inverse_mod(n % q, q);
    uint64_t inv = q;
    for (int step = 0; step < 6; step++)
        inv *= 2 - q * inv;
    switch (field) {
    case R_Q:
        return q;
    case R_QINV:
        return (0 - inv) & MASK36;
    case R_QINV40:
        return (0 - inv) & ((((uint64_t)1) << 40) - 1);
    case R_SCALE:
        if (lid < LID_P) {
            uint64_t d = inverse_mod(dhat_mod(digit_of(lid), lid, q), q);
            return mulmod(mulmod(ninv, d, q), r, q);
        } else {
            uint64_t d = inverse_mod(phat_mod(lid - LID_P, q), q);
            return mulmod(mulmod(ninv, d, q), r2, q);
        }
    case R_C1:
        return lid < LID_P ? mulmod(inverse_mod(phat_mod(-1, q), q), r2, q) : 0;
    case R_C2:
        return lid < LID_P ? mulmod(inverse_mod(phat_mod(-1, q), q), r, q) : 0;
    default:
        return 0;
    }
}

int sref_mat_size(void)
{
    int size = 0;
    for (int j = 0; j < dnum(); j++)
        size += digit_cnt(j) * (job_l + job_k - digit_cnt(j));
    return size + job_l * job_k;
}

/* matrix entry at an address: c 2^40 mod target */
uint64_t sref_mat(int addr)
{
    int base = 0;
    for (int j = 0; j < dnum(); j++) {
        int cnt = digit_cnt(j), lo = digit_lo(j);
        int targets = job_l + job_k - cnt;
        if (addr < base + targets * cnt) {
            int t = (addr - base) / cnt, s = (addr - base) % cnt;
            uint64_t m;
            if (t < job_k) {
                m = q_word[job_kl + t];
            } else {
                int tq = t - job_k;
                m = q_word[tq < lo ? tq : tq + cnt];
            }
            uint64_t c = dhat_mod(j, lo + s, m);
            return mulmod(c, (((uint64_t)1) << 40) % m, m);
        }
        base += targets * cnt;
    }
    int i = (addr - base) / job_k, k = (addr - base) % job_k;
    uint64_t m = q_word[i];
    return mulmod(phat_mod(k, m), (((uint64_t)1) << 40) % m, m);
}

/* table entries: lo[e] = psi^e R, hi[h] = psi^(512 h) R */
uint64_t sref_table(int lid, int hi, int idx)
{
    int e = lid_entry(lid);
    uint64_t q = q_word[e], psi = psi_word[e];
    uint64_t r = ((uint64_t)1 << R_BITS) % q;
    uint64_t x = hi ? (uint64_t)idx * 512 : (uint64_t)idx;
    return mulmod(powmod(psi, x, q), r, q);
}

int sref_hi_size(int logn)
{
    return (2 << logn) / 512;
}

#ifdef __cplusplus
}
#endif
