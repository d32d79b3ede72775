#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dbf_model.h"

#define LANES 16
#define DEPTH 256
#define ARRAY_ROWS 4
#define ARRAY_COLS 16
#define ROWREG_DEPTH 512
#define NUM_MODULI 64
#define LOGN_MIN 5
#define LOGN_MAX 8
#define BUFFERS (8 * DEPTH / LANES)
#define ROWS_PER_BUFFER (LANES / 8)
#define PROGRAM_LENGTH 20000
#define SEED 0x5eed2026u

static const uint32_t primes[] = {786433, 65537, 1179649, 2013265921, 1811939329, 2113929217};

static const int opcodes[] = {0x01, 0x02, 0x03, 0x04, 0x05, 0x08, 0x10, 0x11,
                              0x20, 0x21, 0x22, 0x23, 0x24, 0x25, 0x26, 0x30,
                              0x31, 0x32, 0x40, 0x50, 0x60, 0x61, 0x70, 0x71};

static uint64_t rng_state = SEED;
static long mismatches;
static long checks;

static uint32_t next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 11);
}

static uint32_t below(uint32_t bound)
{
    return bound ? next_random() % bound : 0;
}

static void set_field(uint32_t w[8], unsigned lo, unsigned width, uint64_t value)
{
    unsigned i;

    for (i = 0; i < width; i++) {
        unsigned bit = lo + i;

        if ((value >> i) & 1)
            w[bit / 32] |= 1u << (bit % 32);
        else
            w[bit / 32] &= ~(1u << (bit % 32));
    }
}

static uint64_t get_field(const uint32_t w[8], unsigned lo, unsigned width)
{
    uint64_t value = 0;
    unsigned i;

    for (i = 0; i < width; i++) {
        unsigned bit = lo + i;

        value |= (uint64_t)((w[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
}

static void expect(int condition, long step, const char *what)
{
    checks++;
    if (!condition) {
        mismatches++;
        if (mismatches < 20)
            printf("MISMATCH step %ld: %s\n", step, what);
    }
}

/* a mostly legal instruction with fields drawn near their limits */
static void random_instruction(uint32_t w[8])
{
    int opcode =
        below(50) == 0 ? (int)below(256) : opcodes[below(sizeof opcodes / sizeof *opcodes)];
    int logn = below(20) == 0 ? (int)below(32) : LOGN_MIN + (int)below(LOGN_MAX - LOGN_MIN + 1);
    uint32_t k = 1 + below(15);
    uint32_t count = 1 + below(3);

    memset(w, 0, 8 * sizeof *w);
    set_field(w, 0, 8, (uint64_t)opcode);
    set_field(w, 8, 1, below(12) == 0);
    set_field(w, 16, 16, below(1u << 16));
    set_field(w, 32, 5, (uint64_t)logn);
    set_field(w, 40, 6, below(8) == 0 ? below(64) : below(6));
    set_field(w, 48, 16, below(BUFFERS + 2));
    set_field(w, 64, 16, below(BUFFERS + 2));
    set_field(w, 80, 16, below(BUFFERS + 2));
    set_field(w, 96, 16, below(BUFFERS + 2));
    set_field(w, 112, 16, below(BUFFERS + 2));
    set_field(w, 128, 64, (uint64_t)below(64) * 1024 + (below(30) == 0 ? 64 : 0));
    set_field(w, 192, 32, next_random());
    set_field(w, 224, 32, below(4) * 1024 + below(3));

    if (below(10) != 0) {
        if (opcode == 0x01 || opcode == 0x04 || opcode == 0x05 || opcode == 0x30 || opcode == 0x08)
            set_field(w, 32, 5, 0);
        if (opcode == 0x01 || opcode == 0x02 || opcode == 0x03 || opcode == 0x70 || opcode == 0x71)
            set_field(w, 40, 6, 0);
    }

    switch (opcode) {
    case 0x04:
    case 0x05:
        set_field(w, 192, 32, 1 + below(6));
        set_field(w, 224, 32, below(4) * 1024);
        set_field(w, 32, 5, 0);
        break;
    case 0x08:
        set_field(w, 40, 6, below(8));
        set_field(w, 128, 64, 0x100000 + 64 * below(8));
        set_field(w, 32, 5, 0);
        break;
    case 0x24:
    case 0x25:
        set_field(w, 192, 32, below(70000));
        set_field(w, 224, 32, below(6));
        break;
    case 0x26:
        set_field(w, 9, 1, below(2));
        break;
    case 0x30:
        set_field(w, 192, 32, 1 + below(8));
        set_field(w, 224, 32, below(ROWREG_DEPTH));
        set_field(w, 32, 5, 0);
        set_field(w, 40, 6, 0);
        break;
    case 0x31:
        set_field(w, 192, 32, k | count << 16);
        set_field(w, 128, 64, (uint64_t)0x7fffffff | (uint64_t)0x7fffffff << 32);
        set_field(w, 11, 1, below(2));
        break;
    case 0x32:
        set_field(w, 192, 32, (64 + below(80)) | count << 16);
        set_field(w, 128, 64,
                  below(4) == 0 ? next_random()
                                : (uint64_t)0x7fffffff | (uint64_t)0x7fffffff << 32);
        set_field(w, 11, 1, below(2));
        break;
    case 0x40:
        set_field(w, 192, 32, (2 * below(600) + 1) % (2u << LOGN_MAX));
        set_field(w, 10, 1, below(2));
        break;
    case 0x60:
    case 0x61:
        set_field(w, 192, 32, below(34));
        set_field(w, 40, 6, 3);
        break;
    default:
        break;
    }
    if (below(40) == 0)
        set_field(w, 14, 2, 1);
    if (get_field(w, 8, 1))
        set_field(w, 12, 2, 0);
}

static int spm_words_below(const dbf_model *m, uint32_t buffer, int logn, uint64_t bound)
{
    uint32_t rows = (1u << logn) / LANES;
    uint32_t first = buffer * ROWS_PER_BUFFER;
    uint32_t r;
    uint32_t lane;

    for (r = 0; r < rows; r++)
        for (lane = 0; lane < LANES; lane++)
            if (dbf_model_spm_word_defined(m, first + r, lane) &&
                dbf_model_spm_read(m, first + r, lane) >= bound)
                return 0;
    return 1;
}

/* every defined output word lies below its modulus */
static void check_ranges(const dbf_model *m, const uint32_t w[8], long step)
{
    int opcode = (int)get_field(w, 0, 8);
    int logn = (int)get_field(w, 32, 5);
    int mod = (int)get_field(w, 40, 6);
    uint32_t dst0 = (uint32_t)get_field(w, 48, 16);
    uint32_t dst1 = (uint32_t)get_field(w, 64, 16);
    uint32_t imm = (uint32_t)get_field(w, 192, 32);
    uint32_t span = logn > LOGN_MIN ? 1u << (logn - LOGN_MIN) : 1;
    int i;

    switch (opcode) {
    case 0x10:
    case 0x11:
    case 0x20:
    case 0x21:
    case 0x22:
    case 0x23:
    case 0x24:
    case 0x25:
    case 0x50:
        expect(spm_words_below(m, dst0, logn, dbf_model_mod_q(m, (uint32_t)mod)), step,
               "result range");
        break;
    case 0x26:
        expect(spm_words_below(m, dst0, logn, dbf_model_mod_q(m, (uint32_t)mod)), step,
               "KSIP d0 range");
        expect(spm_words_below(m, dst1, logn, dbf_model_mod_q(m, (uint32_t)mod)), step,
               "KSIP d1 range");
        break;
    case 0x40:
        if (!get_field(w, 10, 1))
            expect(spm_words_below(m, dst0, logn, dbf_model_mod_q(m, (uint32_t)mod)), step,
                   "AUTO range");
        break;
    case 0x31:
        for (i = 0; i < (int)(imm >> 16); i++)
            expect(spm_words_below(m, dst0 + (uint32_t)i * span, logn,
                                   dbf_model_mod_q(m, (uint32_t)(mod + i))),
                   step, "BCONV range");
        break;
    case 0x60:
        if ((imm & 63) != 0)
            expect(spm_words_below(m, dst0, logn, dbf_model_mod_q(m, (uint32_t)mod)), step,
                   "P2LIFT range");
        break;
    case 0x61:
        if ((imm & 63) != 0)
            expect(spm_words_below(m, dst0, logn, (uint64_t)1 << (imm & 63)), step,
                   "P2RECOVER range");
        break;
    default:
        break;
    }
}

static uint64_t state_digest(const dbf_model *m)
{
    uint64_t h = 1469598103934665603ull;
    uint32_t row;
    uint32_t lane;

    for (row = 0; row < DEPTH; row++)
        for (lane = 0; lane < LANES; lane++) {
            uint32_t word = dbf_model_spm_word_defined(m, row, lane)
                                ? dbf_model_spm_read(m, row, lane)
                                : 0xdeadbeef;

            h = (h ^ word) * 1099511628211ull;
        }
    for (row = 0; row < BUFFERS; row++)
        h = (h ^ (uint64_t)dbf_model_poisoned(m, row)) * 1099511628211ull;
    return h;
}

static void load_moduli(dbf_model *m)
{
    uint32_t i;

    for (i = 0; i < 6; i++) {
        uint32_t w[8];
        uint8_t status[2];

        memset(w, 0, sizeof w);
        set_field(w, 0, 8, 0x08);
        set_field(w, 40, 6, i);
        set_field(w, 128, 64, 0x100000 + 64 * i);
        dbf_model_exec(m, w, 0, status);
        expect(status[0] == 0, -1, "modulus preload");
    }
}

static uint64_t run_program(long *statuses_seen)
{
    dbf_model *m = dbf_model_new(LANES, DEPTH, ARRAY_ROWS, ARRAY_COLS, ROWREG_DEPTH, NUM_MODULI);
    int pending_valid[4] = {0, 0, 0, 0};
    long step;
    uint32_t i;
    uint64_t digest;

    rng_state = SEED;
    dbf_model_set_cluster_id(m, 1);

    /* modulus records, roots unused by the checks */
    for (i = 0; i < 6; i++) {
        uint32_t record[16];

        memset(record, 0, sizeof record);
        record[0] = primes[i];
        record[1] = 1;
        record[2] = 1;
        dbf_model_mem_write(m, 0x100000 + 64 * i, (const uint8_t *)record, sizeof record);
    }

    /* random memory image */
    for (i = 0; i < 64 * 1024 / 4; i++) {
        uint32_t word = below(2) ? below(65537) : next_random();

        dbf_model_mem_write(m, 4 * (uint64_t)i, (const uint8_t *)&word, 4);
    }
    load_moduli(m);
    dbf_model_mem_error(m, 5 * 1024 + 64, 8, 2);
    dbf_model_mem_error(m, 9 * 1024, 1024, 3);

    for (step = 0; step < PROGRAM_LENGTH; step++) {
        uint32_t w[8];
        uint8_t status[2];
        int ring = (int)below(4);
        int count;
        int k;

        random_instruction(w);
        if (below(200) == 0) {
            dbf_model_reset(m, (int)below(2));
            memset(pending_valid, 0, sizeof pending_valid);
            load_moduli(m);
        }
        if (below(30) == 0) {
            uint32_t limb[1u << LOGN_MAX];
            uint32_t n = 1u << (LOGN_MIN + below(4));

            for (k = 0; k < (int)n; k++)
                limb[k] = below(65537);
            dbf_model_xch_supply(m, below(4), (uint32_t)get_field(w, 192, 16), limb, n);
        }

        count = dbf_model_exec(m, w, ring, status);
        expect(count == (pending_valid[ring] ? 2 : (get_field(w, 8, 1) ? 0 : 1)), step,
               "status count");
        for (k = 0; k < count; k++) {
            expect(status[k] <= 0x13 && status[k] != 0x01, step, "status code");
            statuses_seen[status[k] & 0x1f]++;
        }
        if (count == 1 && status[0] == 0)
            check_ranges(m, w, step);
        if (count == 2 && status[0] == 0 && status[1] == 0)
            check_ranges(m, w, step);
        pending_valid[ring] = count == 0;

        /* every exchange limb sent is taken at once */
        {
            uint32_t words[1u << LOGN_MAX];
            uint32_t peer;
            uint32_t tag;

            while (dbf_model_xch_take(m, &peer, &tag, words, 1u << LOGN_MAX))
                ;
        }
    }
    digest = state_digest(m);
    dbf_model_free(m);
    return digest;
}

int main(void)
{
    long first_seen[32];
    long second_seen[32];
    uint64_t first;
    uint64_t second;
    int code;
    int kinds = 0;

    memset(first_seen, 0, sizeof first_seen);
    memset(second_seen, 0, sizeof second_seen);
    first = run_program(first_seen);
    second = run_program(second_seen);
    expect(first == second, -1, "the same program gives the same state");

    for (code = 0; code < 32; code++) {
        if (first_seen[code]) {
            printf("status 0x%02x seen %ld times\n", code, first_seen[code]);
            kinds++;
        }
    }
    expect(first_seen[0] > PROGRAM_LENGTH / 20, -1, "enough instructions finish OK");
    expect(kinds >= 12, -1, "enough distinct statuses");
    printf("%ld checks, %ld mismatches\n", checks, mismatches);
    return mismatches == 0 && checks > 0 ? 0 : 1;
}
