#include <stdlib.h>

#include "svdpi.h"

#include "dbf_model.h"

void *dbf_dpi_new(int lanes, int bank_depth, int array_rows, int array_cols, int rowreg_depth,
                  int num_moduli)
{
    return dbf_model_new(lanes, bank_depth, array_rows, array_cols, rowreg_depth, num_moduli);
}

void dbf_dpi_free(void *m)
{
    dbf_model_free((dbf_model *)m);
}

void dbf_dpi_set_cluster_id(void *m, int cluster_id)
{
    dbf_model_set_cluster_id((dbf_model *)m, cluster_id);
}

void dbf_dpi_set_units(void *m, int units_present)
{
    dbf_model_set_units((dbf_model *)m, (uint32_t)units_present);
}

/* execution */

int dbf_dpi_exec(void *m, const svBitVecVal *instr, int ring, svBitVecVal *status)
{
    uint32_t words[8];
    uint8_t result[2];
    int count;
    int i;

    for (i = 0; i < 8; i++)
        words[i] = (uint32_t)instr[i];
    count = dbf_model_exec((dbf_model *)m, words, ring, result);
    status[0] = (svBitVecVal)result[0] | (svBitVecVal)result[1] << 8;
    return count;
}

void dbf_dpi_reset(void *m, int soft)
{
    dbf_model_reset((dbf_model *)m, soft);
}

int dbf_dpi_poisoned(void *m, int buffer)
{
    return dbf_model_poisoned((dbf_model *)m, (uint32_t)buffer);
}

/* scratchpad and row register file */

int dbf_dpi_spm_read(void *m, int row, int lane)
{
    return (int)dbf_model_spm_read((dbf_model *)m, (uint32_t)row, (uint32_t)lane);
}

void dbf_dpi_spm_write(void *m, int row, int lane, int word)
{
    dbf_model_spm_write((dbf_model *)m, (uint32_t)row, (uint32_t)lane, (uint32_t)word);
}

int dbf_dpi_spm_defined(void *m, int row)
{
    return dbf_model_spm_defined((dbf_model *)m, (uint32_t)row);
}

int dbf_dpi_spm_word_defined(void *m, int row, int lane)
{
    return dbf_model_spm_word_defined((dbf_model *)m, (uint32_t)row, (uint32_t)lane);
}

int dbf_dpi_rowreg_read(void *m, int array_row, int word)
{
    return (int)dbf_model_rowreg_read((dbf_model *)m, (uint32_t)array_row, (uint32_t)word);
}

int dbf_dpi_mod_loaded(void *m, int index)
{
    return dbf_model_mod_loaded((dbf_model *)m, (uint32_t)index);
}

int dbf_dpi_mod_q(void *m, int index)
{
    return (int)dbf_model_mod_q((dbf_model *)m, (uint32_t)index);
}

/* memory image by 64-byte beat */

void dbf_dpi_mem_write_beat(void *m, unsigned long long addr, const svBitVecVal *data,
                            const svBitVecVal *strobe)
{
    uint8_t byte;
    int i;

    for (i = 0; i < 64; i++) {
        if (!((strobe[i / 32] >> (i % 32)) & 1))
            continue;
        byte = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
        dbf_model_mem_write((dbf_model *)m, addr + (uint64_t)i, &byte, 1);
    }
}

void dbf_dpi_mem_read_beat(void *m, unsigned long long addr, svBitVecVal *data)
{
    uint8_t bytes[64];
    int i;

    dbf_model_mem_read((dbf_model *)m, addr, bytes, sizeof bytes);
    for (i = 0; i < 16; i++)
        data[i] = (svBitVecVal)bytes[4 * i] | (svBitVecVal)bytes[4 * i + 1] << 8 |
                  (svBitVecVal)bytes[4 * i + 2] << 16 | (svBitVecVal)bytes[4 * i + 3] << 24;
}

int dbf_dpi_mem_defined(void *m, unsigned long long addr, int len)
{
    return dbf_model_mem_defined((dbf_model *)m, addr, (size_t)len);
}

void dbf_dpi_mem_error(void *m, unsigned long long base, unsigned long long len, int resp)
{
    dbf_model_mem_error((dbf_model *)m, base, len, resp);
}

void dbf_dpi_mem_error_clear(void *m)
{
    dbf_model_mem_error_clear((dbf_model *)m);
}

/* exchange limbs as open arrays of words */

void dbf_dpi_xch_supply(void *m, int peer, int tag, const svOpenArrayHandle words)
{
    int count = svSize(words, 1);
    int low = svLow(words, 1);
    uint32_t *buffer = malloc((size_t)(count ? count : 1) * sizeof *buffer);
    int i;

    for (i = 0; i < count; i++)
        buffer[i] = *(const uint32_t *)svGetArrElemPtr1(words, low + i);
    dbf_model_xch_supply((dbf_model *)m, (uint32_t)peer, (uint32_t)tag, buffer, (size_t)count);
    free(buffer);
}

int dbf_dpi_xch_take(void *m, int *peer, int *tag, const svOpenArrayHandle words)
{
    int capacity = svSize(words, 1);
    int low = svLow(words, 1);
    uint32_t *buffer = malloc((size_t)(capacity ? capacity : 1) * sizeof *buffer);
    uint32_t from = 0;
    uint32_t which = 0;
    size_t count;
    size_t i;

    count = dbf_model_xch_take((dbf_model *)m, &from, &which, buffer, (size_t)capacity);
    for (i = 0; i < count; i++)
        *(uint32_t *)svGetArrElemPtr1(words, low + (int)i) = buffer[i];
    *peer = (int)from;
    *tag = (int)which;
    free(buffer);
    return (int)count;
}

void dbf_dpi_xch_fail(void *m, int peer, int tag, int status)
{
    dbf_model_xch_fail((dbf_model *)m, (uint32_t)peer, (uint32_t)tag, status);
}

void dbf_dpi_xch_link(void *a, void *b)
{
    dbf_model_xch_link((dbf_model *)a, (dbf_model *)b);
}

/* reference hash of a byte string held in an open array */

void dbf_dpi_shake128(const svOpenArrayHandle in, int length, const svOpenArrayHandle out)
{
    int in_len = length < svSize(in, 1) ? length : svSize(in, 1);
    int out_len = svSize(out, 1);
    uint8_t *message = malloc((size_t)(in_len ? in_len : 1));
    uint8_t *digest = malloc((size_t)(out_len ? out_len : 1));
    int i;

    for (i = 0; i < in_len; i++)
        message[i] = *(const uint8_t *)svGetArrElemPtr1(in, svLow(in, 1) + i);
    dbf_model_shake128(message, (size_t)in_len, digest, (size_t)out_len);
    for (i = 0; i < out_len; i++)
        *(uint8_t *)svGetArrElemPtr1(out, svLow(out, 1) + i) = digest[i];
    free(message);
    free(digest);
}
