#include <string.h>

#include "dbf_model_int.h"

static uint64_t keccak_rc[24];
static unsigned keccak_rot[25];
static int keccak_ready;

static int lfsr_bit(unsigned t)
{
    unsigned r = 1;
    unsigned i;

    for (i = 0; i < t % 255; i++) {
        r <<= 1;
        if (r & 0x100)
            r ^= 0x171;
    }
    return (int)(r & 1);
}

static void keccak_tables(void)
{
    unsigned round;
    unsigned t;
    unsigned x = 1;
    unsigned y = 0;

    for (round = 0; round < 24; round++) {
        uint64_t rc = 0;
        unsigned j;

        for (j = 0; j < 7; j++)
            if (lfsr_bit(j + 7 * round))
                rc |= (uint64_t)1 << ((1u << j) - 1);
        keccak_rc[round] = rc;
    }

    keccak_rot[0] = 0;
    for (t = 0; t < 24; t++) {
        unsigned next_y = (2 * x + 3 * y) % 5;

        keccak_rot[x + 5 * y] = ((t + 1) * (t + 2) / 2) % 64;
        x = y;
        y = next_y;
    }
    keccak_ready = 1;
}

static uint64_t rotl(uint64_t v, unsigned s)
{
    return s ? (v << s) | (v >> (64 - s)) : v;
}

void dbf_keccak_f1600(uint64_t state[25])
{
    unsigned round;

    if (!keccak_ready)
        keccak_tables();

    for (round = 0; round < 24; round++) {
        uint64_t column[5];
        uint64_t moved[25];
        unsigned x;
        unsigned y;

        /* theta */
        for (x = 0; x < 5; x++)
            column[x] = state[x] ^ state[x + 5] ^ state[x + 10] ^ state[x + 15] ^ state[x + 20];
        for (x = 0; x < 5; x++) {
            uint64_t d = column[(x + 4) % 5] ^ rotl(column[(x + 1) % 5], 1);

            for (y = 0; y < 5; y++)
                state[x + 5 * y] ^= d;
        }

        /* rho and pi */
        for (x = 0; x < 5; x++)
            for (y = 0; y < 5; y++)
                moved[y + 5 * ((2 * x + 3 * y) % 5)] =
                    rotl(state[x + 5 * y], keccak_rot[x + 5 * y]);

        /* chi */
        for (y = 0; y < 5; y++)
            for (x = 0; x < 5; x++)
                state[x + 5 * y] =
                    moved[x + 5 * y] ^ (~moved[(x + 1) % 5 + 5 * y] & moved[(x + 2) % 5 + 5 * y]);

        /* iota */
        state[0] ^= keccak_rc[round];
    }
}

static void xor_byte(uint64_t state[25], size_t position, uint8_t value)
{
    state[position / 8] ^= (uint64_t)value << (8 * (position % 8));
}

void dbf_shake_init(dbf_shake *s, const uint8_t *in, size_t in_len)
{
    size_t fill = 0;
    size_t i;

    memset(s->state, 0, sizeof s->state);
    for (i = 0; i < in_len; i++) {
        xor_byte(s->state, fill, in[i]);
        fill++;
        if (fill == DBF_SHAKE_RATE) {
            dbf_keccak_f1600(s->state);
            fill = 0;
        }
    }

    /* shake domain bits and pad10*1 */
    xor_byte(s->state, fill, 0x1f);
    xor_byte(s->state, DBF_SHAKE_RATE - 1, 0x80);
    dbf_keccak_f1600(s->state);
    s->offset = 0;
    s->bit_buffer = 0;
    s->bit_count = 0;
}

uint8_t dbf_shake_byte(dbf_shake *s)
{
    uint8_t value;

    if (s->offset == DBF_SHAKE_RATE) {
        dbf_keccak_f1600(s->state);
        s->offset = 0;
    }
    value = (uint8_t)(s->state[s->offset / 8] >> (8 * (s->offset % 8)));
    s->offset++;
    return value;
}

uint64_t dbf_shake_bits(dbf_shake *s, unsigned count)
{
    uint64_t value;

    while (s->bit_count < count) {
        s->bit_buffer |= (uint64_t)dbf_shake_byte(s) << s->bit_count;
        s->bit_count += 8;
    }
    value = s->bit_buffer & (((uint64_t)1 << count) - 1);
    s->bit_buffer >>= count;
    s->bit_count -= count;
    return value;
}

void dbf_model_shake128(const uint8_t *in, size_t in_len, uint8_t *out, size_t out_len)
{
    dbf_shake s;
    size_t i;

    dbf_shake_init(&s, in, in_len);
    for (i = 0; i < out_len; i++)
        out[i] = dbf_shake_byte(&s);
}
