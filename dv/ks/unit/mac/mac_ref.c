#include <stdint.h>

typedef unsigned __int128 u128;

#define RES_BITS 36
#define RES_MASK ((UINT64_C(1) << RES_BITS) - 1)

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t mul_mod(uint64_t a, uint64_t b, uint64_t m)
{
    return (uint64_t)(((u128)a * b) % m);
}

/* inverse of a modulo m by the extended Euclidean algorithm, gcd(a, m) = 1 */
static uint64_t inv_mod(uint64_t a, uint64_t m)
{
    __int128 t = 0, new_t = 1;
    __int128 r = m, new_r = a % m;

    while (new_r != 0) {
        __int128 quot = r / new_r;
        __int128 tmp;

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

static uint64_t pow2_mod(int bits, uint64_t q)
{
    return (uint64_t)(((u128)1 << bits) % q);
}

/* -q^-1 mod 2^36 */
uint64_t mac_ref_qinv(uint64_t q)
{
    uint64_t inv = inv_mod(q, UINT64_C(1) << RES_BITS);

    return (0 - inv) & RES_MASK;
}

/* a b 2^-36 mod q, by the inverse of 2^36 rather than by reduction */
uint64_t mac_ref_mulr(uint64_t a, uint64_t b, uint64_t q)
{
    uint64_t rinv = inv_mod(pow2_mod(RES_BITS, q), q);

    return mul_mod(mul_mod(a % q, b % q, q), rinv, q);
}

/* ModDown output (acc R - z) P^-1 mod q */
uint64_t mac_ref_combine(uint64_t acc, uint64_t z, uint64_t pinv, uint64_t q)
{
    uint64_t acc_r = mul_mod(acc % q, pow2_mod(RES_BITS, q), q);
    uint64_t diff = (acc_r + q - z % q) % q;

    return mul_mod(diff, pinv, q);
}

/* the record constants of a Q limb: P^-1 R^2 and P^-1 R mod q */
uint64_t mac_ref_c1(uint64_t pinv, uint64_t q)
{
    return mul_mod(pinv, mul_mod(pow2_mod(RES_BITS, q), pow2_mod(RES_BITS, q), q), q);
}

uint64_t mac_ref_c2(uint64_t pinv, uint64_t q)
{
    return mul_mod(pinv, pow2_mod(RES_BITS, q), q);
}

static uint64_t mix(uint64_t x)
{
    x ^= x >> 33;
    x *= UINT64_C(0xff51afd7ed558ccd);
    x ^= x >> 33;
    x *= UINT64_C(0xc4ceb9fe1a85ec53);
    x ^= x >> 33;
    return x;
}

/*
 * odd moduli of four kinds: 0 the largest below 2^36, 1 in the top half of
 * the 36-bit range, 2 small (3 to 4095), 3 anywhere from 2^20
 */
uint64_t mac_ref_modulus(int kind, uint32_t seed)
{
    uint64_t r = mix((uint64_t)seed * UINT64_C(0x9e3779b97f4a7c15) + (uint64_t)kind);

    switch (kind) {
    case 0:
        return RES_MASK - 2 * (r % 32);
    case 1:
        return ((UINT64_C(1) << (RES_BITS - 1)) | (r & RES_MASK)) | 1;
    case 2:
        return 3 + 2 * (r % 2046);
    default:
        return (((r & RES_MASK) | (UINT64_C(1) << 20)) | 1) & RES_MASK;
    }
}

#ifdef __cplusplus
}
#endif
