#ifndef DBF_MODEL_H
#define DBF_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct dbf_model dbf_model;

/* status codes */
#define DBF_ST_OK 0x00
#define DBF_ST_CANCELLED 0x01
#define DBF_ST_ILLEGAL_OPCODE 0x02
#define DBF_ST_ILLEGAL_FIELD 0x03
#define DBF_ST_BUFFER_RANGE 0x04
#define DBF_ST_LOGN_RANGE 0x05
#define DBF_ST_MOD_NOT_LOADED 0x06
#define DBF_ST_MOD_ROOT 0x07
#define DBF_ST_K_RANGE 0x08
#define DBF_ST_OVERFLOW_BOUND 0x09
#define DBF_ST_BETA_RANGE 0x0a
#define DBF_ST_OVERLAP 0x0b
#define DBF_ST_POISONED 0x0c
#define DBF_ST_AXI_SLVERR 0x0d
#define DBF_ST_AXI_DECERR 0x0e
#define DBF_ST_XCH_TIMEOUT 0x0f
#define DBF_ST_XCH_PROTOCOL 0x10
#define DBF_ST_CHAIN 0x11
#define DBF_ST_CHAIN_PARTNER 0x12
#define DBF_ST_UNIT_ABSENT 0x13
#define DBF_ST_FETCH_ERROR 0x14

/* AXI responses */
#define DBF_RESP_OKAY 0
#define DBF_RESP_SLVERR 2
#define DBF_RESP_DECERR 3

/* construction */
dbf_model *dbf_model_new(int lanes, int bank_depth, int array_rows, int array_cols,
                         int rowreg_depth, int num_moduli);
void dbf_model_free(dbf_model *m);
void dbf_model_set_cluster_id(dbf_model *m, int cluster_id);
void dbf_model_set_units(dbf_model *m, uint32_t units_present);

/* memory image */
void dbf_model_mem_write(dbf_model *m, uint64_t addr, const uint8_t *data, size_t len);
void dbf_model_mem_read(const dbf_model *m, uint64_t addr, uint8_t *data, size_t len);
int dbf_model_mem_defined(const dbf_model *m, uint64_t addr, size_t len);
void dbf_model_mem_error(dbf_model *m, uint64_t base, uint64_t len, int resp);
void dbf_model_mem_write_error(dbf_model *m, uint64_t base, uint64_t len, int resp);
void dbf_model_mem_error_clear(dbf_model *m);
void dbf_model_mem_hold_failed_stores(dbf_model *m, int hold);

/* scratchpad */
uint32_t dbf_model_spm_read(const dbf_model *m, uint32_t row, uint32_t lane);
void dbf_model_spm_write(dbf_model *m, uint32_t row, uint32_t lane, uint32_t word);
int dbf_model_spm_defined(const dbf_model *m, uint32_t row);
int dbf_model_spm_word_defined(const dbf_model *m, uint32_t row, uint32_t lane);

/* row register file and modulus table */
uint32_t dbf_model_rowreg_read(const dbf_model *m, uint32_t array_row, uint32_t word);
int dbf_model_mod_loaded(const dbf_model *m, uint32_t index);
uint32_t dbf_model_mod_q(const dbf_model *m, uint32_t index);

/* execution */
int dbf_model_exec(dbf_model *m, const uint32_t instr[8], int ring, uint8_t status[2]);
void dbf_model_reset(dbf_model *m, int soft);
int dbf_model_poisoned(const dbf_model *m, uint32_t buffer);

/* exchange */
void dbf_model_xch_supply(dbf_model *m, uint32_t peer, uint32_t tag, const uint32_t *words,
                          size_t count);
size_t dbf_model_xch_take(dbf_model *m, uint32_t *peer, uint32_t *tag, uint32_t *words,
                          size_t max_words);
void dbf_model_xch_fail(dbf_model *m, uint32_t peer, uint32_t tag, int status);
void dbf_model_xch_link(dbf_model *a, dbf_model *b);

/* reference arithmetic */
void dbf_model_shake128(const uint8_t *in, size_t in_len, uint8_t *out, size_t out_len);

#ifdef __cplusplus
}
#endif

#endif
