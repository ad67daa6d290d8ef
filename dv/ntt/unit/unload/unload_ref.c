#include <stdint.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t mul_mod(uint64_t a, uint64_t b, uint64_t m)
{
    return (uint64_t)(((u128)a * b) % m);
}

static uint64_t pow_mod(uint64_t base, uint64_t exp, uint64_t m)
{
    uint64_t result = 1 % m;

    base %= m;
    while (exp) {
        if (exp & 1)
            result = mul_mod(result, base, m);
        base = mul_mod(base, base, m);
        exp >>= 1;
    }
    return result;
}

/* Miller-Rabin with the first seven prime bases, exact below 3.4e14 */
static int is_prime(uint64_t n)
{
    static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17};
    uint64_t d = n - 1;
    int s = 0;

    if (n < 2)
        return 0;
    for (int k = 0; k < 7; k++)
        if (n % bases[k] == 0)
            return n == bases[k];
    while ((d & 1) == 0) {
        d >>= 1;
        s++;
    }
    for (int k = 0; k < 7; k++) {
        uint64_t x = pow_mod(bases[k], d, n);

        if (x == 1 || x == n - 1)
            continue;
        int witness = 1;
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

static uint64_t lcg(uint64_t *state)
{
    *state = *state * 6364136223846793005ULL + 1442695040888963407ULL;
    return *state >> 17;
}

/* a prime q below 2^36 with q = 1 mod 2^(log_n + 1) */
uint64_t frs_ntt_ref_prime(uint32_t seed, int log_n)
{
    uint64_t state = seed * 2654435761ULL + 1;
    uint64_t step = (uint64_t)1 << (log_n + 1);

    for (;;) {
        uint64_t k = lcg(&state) % (((uint64_t)1 << 36) / step - 2) + 1;
        uint64_t q = k * step + 1;

        if (is_prime(q))
            return q;
    }
}

/* a primitive 2N-th root of unity mod q */
uint64_t frs_ntt_ref_psi(uint64_t q, int log_n, uint32_t seed)
{
    uint64_t state = seed * 40503ULL + 7;
    uint64_t two_n = (uint64_t)1 << (log_n + 1);

    for (;;) {
        uint64_t g = lcg(&state) % (q - 3) + 2;
        uint64_t psi = pow_mod(g, (q - 1) / two_n, q);

        if (pow_mod(psi, two_n / 2, q) == q - 1)
            return psi;
    }
}

/* -q^-1 mod 2^36, by Newton steps on the odd q */
uint64_t frs_ntt_ref_qinv(uint64_t q)
{
    const uint64_t mask = ((uint64_t)1 << 36) - 1;
    uint64_t inv = q;

    for (int k = 0; k < 6; k++)
        inv = (inv * (2 - q * inv)) & mask;
    return (0 - inv) & mask;
}

static uint64_t n_inverse(uint64_t q, int log_n)
{
    return pow_mod((uint64_t)1 << log_n, q - 2, q);
}

static uint64_t montgomery(uint64_t x, uint64_t q)
{
    return (uint64_t)((((u128)x) << 36) % q);
}

/* table entry as setup writes it: kind 0 T_lo, 1 T_hi, 2 factor T_hi */
uint64_t frs_ntt_ref_entry(uint64_t q, uint64_t psi, int log_n, int inverse, int kind,
                           uint32_t index)
{
    int split = (log_n + 2) / 2;
    uint64_t value;

    if (kind == 0)
        return montgomery(pow_mod(psi, index, q), q);
    value = pow_mod(psi, (uint64_t)index << split, q);
    if (kind == 2 && inverse)
        value = mul_mod(value, n_inverse(q, log_n), q);
    return montgomery(value, q);
}

/* psi^e R mod q, or N^-1 psi^e R mod q from an inverse job's factor copies */
uint64_t frs_ntt_ref_lookup(uint64_t q, uint64_t psi, int log_n, int inverse, int factor,
                            uint64_t exp)
{
    uint64_t value = pow_mod(psi, exp % ((uint64_t)2 << log_n), q);

    if (factor && inverse)
        value = mul_mod(value, n_inverse(q, log_n), q);
    return montgomery(value, q);
}

/* pass-1 output: forward c[k1, i2] = psi^((2 k1 + 1) i2) b with lane column
   i2 and row k1, inverse d[k1, i2] = N^-1 psi^(-(2 k1 + 1) i2) b with lane
   column k1 and row i2 */
uint64_t frs_ntt_ref_scale(uint64_t q, uint64_t psi, int log_n, int inverse, uint32_t column,
                           uint32_t row, uint64_t coef)
{
    uint64_t two_n = (uint64_t)2 << log_n;
    uint64_t exp;
    uint64_t factor;

    if (!inverse) {
        exp = ((2 * (uint64_t)row + 1) * column) % two_n;
        factor = pow_mod(psi, exp, q);
    } else {
        exp = ((2 * (uint64_t)column + 1) * row) % two_n;
        factor = pow_mod(psi, (two_n - exp) % two_n, q);
        factor = mul_mod(factor, n_inverse(q, log_n), q);
    }
    return mul_mod(coef, factor, q);
}

#ifdef __cplusplus
}
#endif
