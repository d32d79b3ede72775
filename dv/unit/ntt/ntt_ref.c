#include <stdint.h>
#include <stdlib.h>

static uint32_t mul_mod(uint32_t a, uint32_t b, uint32_t q)
{
    return (uint32_t)(((uint64_t)a * b) % q);
}

static uint32_t pow_mod(uint32_t base, uint64_t e, uint32_t q)
{
    uint32_t r = 1 % q;
    while (e) {
        if (e & 1)
            r = mul_mod(r, base, q);
        base = mul_mod(base, base, q);
        e >>= 1;
    }
    return r;
}

/* definition: A[E] = sum a[n] psi^((2E+1)n), a[n] = N^-1 sum A[E] psi^-((2E+1)n) */
static void naive(int log_n, int inverse, uint32_t q, uint32_t psi, const uint32_t *in, uint32_t *out)
{
    uint32_t n_size = 1u << log_n;
    uint32_t root = inverse ? pow_mod(psi, 2 * (uint64_t)n_size - 1, q) : psi;
    uint32_t scale = inverse ? pow_mod(n_size % q, q - 2, q) : 1;
    for (uint32_t k = 0; k < n_size; k++) {
        uint64_t acc = 0;
        /* forward sums over n with root^((2k+1)n), inverse over E with root^((2E+1)k) */
        uint32_t step = inverse ? pow_mod(root, 2 * (uint64_t)k, q) : pow_mod(root, 2 * (uint64_t)k + 1, q);
        uint32_t w = inverse ? pow_mod(root, k, q) : 1;
        for (uint32_t n = 0; n < n_size; n++) {
            acc = (acc + (uint64_t)in[n] * w) % q;
            w = mul_mod(w, step, q);
        }
        out[k] = mul_mod((uint32_t)acc, scale, q);
    }
}

/* twist by root^n, then a cyclic transform by decimation in time on bit-reversed input */
static void fast(int log_n, int inverse, uint32_t q, uint32_t psi, const uint32_t *in, uint32_t *out)
{
    uint32_t n_size = 1u << log_n;
    uint32_t root = inverse ? pow_mod(psi, 2 * (uint64_t)n_size - 1, q) : psi;
    uint32_t *x = (uint32_t *)malloc(n_size * sizeof(uint32_t));
    uint32_t w = 1;
    if (!inverse) {
        for (uint32_t n = 0; n < n_size; n++) {
            x[n] = mul_mod(in[n], w, q);
            w = mul_mod(w, root, q);
        }
    } else {
        for (uint32_t n = 0; n < n_size; n++)
            x[n] = in[n];
    }
    for (uint32_t n = 0; n < n_size; n++) {
        uint32_t rev = 0;
        for (int b = 0; b < log_n; b++)
            rev |= ((n >> b) & 1u) << (log_n - 1 - b);
        if (rev > n) {
            uint32_t t = x[n];
            x[n] = x[rev];
            x[rev] = t;
        }
    }
    uint32_t omega = mul_mod(root, root, q);
    for (uint32_t len = 2; len <= n_size; len <<= 1) {
        uint32_t wl = pow_mod(omega, n_size / len, q);
        for (uint32_t start = 0; start < n_size; start += len) {
            uint32_t wj = 1;
            for (uint32_t j = 0; j < len / 2; j++) {
                uint32_t u = x[start + j];
                uint32_t v = mul_mod(x[start + j + len / 2], wj, q);
                x[start + j] = (u + v) % q;
                x[start + j + len / 2] = (u + q - v) % q;
                wj = mul_mod(wj, wl, q);
            }
        }
    }
    if (!inverse) {
        for (uint32_t k = 0; k < n_size; k++) {
            /* x[k] = sum a[n] psi^n omega^(kn) = A[k] */
            out[k] = x[k];
        }
    } else {
        /* x[n] = sum A[E] root^(2En); untwist by root^n and scale */
        uint32_t scale = pow_mod(n_size % q, q - 2, q);
        w = scale;
        for (uint32_t n = 0; n < n_size; n++) {
            out[n] = mul_mod(x[n], w, q);
            w = mul_mod(w, root, q);
        }
    }
    free(x);
}

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t buffer_in[1 << 16];
static uint32_t buffer_out[1 << 16];

void ntt_ref_put(int index, int value)
{
    buffer_in[index] = (uint32_t)value;
}

int ntt_ref_get(int index)
{
    return (int)buffer_out[index];
}

void ntt_ref_run(int naive_form, int log_n, int inverse, int q, int psi)
{
    if (naive_form)
        naive(log_n, inverse, (uint32_t)q, (uint32_t)psi, buffer_in, buffer_out);
    else
        fast(log_n, inverse, (uint32_t)q, (uint32_t)psi, buffer_in, buffer_out);
}

#ifdef __cplusplus
}
#endif
