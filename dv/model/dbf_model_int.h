#ifndef DBF_MODEL_INT_H
#define DBF_MODEL_INT_H

#include "dbf_model.h"

#define DBF_SHAKE_RATE 168

typedef struct {
    uint64_t state[25];
    size_t offset;
    uint64_t bit_buffer;
    unsigned bit_count;
} dbf_shake;

void dbf_keccak_f1600(uint64_t state[25]);
void dbf_shake_init(dbf_shake *s, const uint8_t *in, size_t in_len);
uint8_t dbf_shake_byte(dbf_shake *s);
uint64_t dbf_shake_bits(dbf_shake *s, unsigned count);

#endif
