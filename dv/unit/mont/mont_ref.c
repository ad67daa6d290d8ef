#include <stdint.h>

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t mod_inverse(uint64_t x, uint64_t m)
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

/* a b 2^-36 mod q, by plain modular arithmetic */
uint64_t frs_ref_mont(uint64_t q, uint64_t a, uint64_t b)
{
    uint64_t r_mod = (uint64_t)(((u128)1 << 36) % q);
    uint64_t r_inv = mod_inverse(r_mod, q);
    uint64_t ab = (uint64_t)(((u128)a * b) % q);

    return (uint64_t)(((u128)ab * r_inv) % q);
}

/* -q^-1 mod 2^36 */
uint64_t frs_ref_qinv(uint64_t q)
{
    const uint64_t r = (uint64_t)1 << 36;
    uint64_t inv = mod_inverse(q % r, r);

    return (r - inv) & (r - 1);
}

#ifdef __cplusplus
}
#endif
