#include <stdint.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

static const uint64_t mask36 = ((uint64_t)1 << 36) - 1;
static const uint64_t mask40 = ((uint64_t)1 << 40) - 1;

/* running sum of raw products, reduced only by frs_ks_bconv_ref_result */
static u128 sum;

/* -t^-1 mod 2^40 for an odd t, by Newton steps */
uint64_t frs_ks_bconv_ref_qinv40(uint64_t t)
{
    uint64_t inv = t;

    for (int k = 0; k < 6; k++)
        inv = (inv * (2 - t * inv)) & mask40;
    return (0 - inv) & mask40;
}

/* a conversion constant c in the stored form c 2^40 mod t */
uint64_t frs_ks_bconv_ref_stored(uint64_t c, uint64_t t)
{
    return (uint64_t)((((u128)c) << 40) % t);
}

/* the constant that a stored entry m stands for, m 2^-40 mod t, with the
   inverse of 2^40 from the extended Euclidean algorithm, so t need not be prime */
uint64_t frs_ks_bconv_ref_constant(uint64_t m, uint64_t t)
{
    int64_t r0 = (int64_t)t;
    int64_t r1 = (int64_t)((((u128)1) << 40) % t);
    int64_t s0 = 0;
    int64_t s1 = 1;

    while (r1 != 0) {
        int64_t quotient = r0 / r1;
        int64_t r2 = r0 - quotient * r1;
        int64_t s2 = s0 - quotient * s1;

        r0 = r1;
        r1 = r2;
        s0 = s1;
        s1 = s2;
    }
    if (r0 != 1)
        return UINT64_MAX;
    if (s0 < 0)
        s0 += (int64_t)t;
    return (uint64_t)(((u128)m * (uint64_t)s0) % t);
}

void frs_ks_bconv_ref_clear(void)
{
    sum = 0;
}

/* one term x c of an output; x is the raw 36-bit word, c the constant */
void frs_ks_bconv_ref_add(uint64_t x, uint64_t c)
{
    sum += (u128)(x & mask36) * c;
}

/* the output, sum of x_s c_(s,t) mod t */
uint64_t frs_ks_bconv_ref_result(uint64_t t)
{
    return (uint64_t)(sum % t);
}

#ifdef __cplusplus
}
#endif
