#include <stdint.h>

#include "dbf_model_int.h"

static unsigned bit_length(uint32_t value)
{
    unsigned length = 0;

    while (value) {
        length++;
        value >>= 1;
    }
    return length;
}

/* words of rows 2 pair and 2 pair + 1 of a key limb, from the SHAKE128 of
 * the reference model and the sampling rule of the operations manual */
void kxu_ref_pair(const int *seed, int imm, int q, int pair, int lanes, int *words)
{
    uint32_t modulus = (uint32_t)q;
    unsigned bits = bit_length(modulus) + 3;
    uint64_t limit = ((uint64_t)1 << bits) / modulus * modulus;
    uint8_t message[42];
    dbf_shake shake;
    int lane = 0;
    int i;

    for (i = 0; i < 8; i++) {
        uint32_t word = (uint32_t)seed[i];
        int k;

        for (k = 0; k < 4; k++)
            message[4 * i + k] = (uint8_t)(word >> (8 * k));
    }
    for (i = 0; i < 4; i++) {
        message[32 + i] = (uint8_t)((uint32_t)imm >> (8 * i));
        message[36 + i] = (uint8_t)(modulus >> (8 * i));
    }
    message[40] = (uint8_t)pair;
    message[41] = (uint8_t)(pair >> 8);

    dbf_shake_init(&shake, message, sizeof message);
    while (lane < 2 * lanes) {
        uint64_t candidate = dbf_shake_bits(&shake, bits);

        if (candidate < limit)
            words[lane++] = (int)(uint32_t)(candidate % modulus);
    }
}
