#include <stdlib.h>
#include <string.h>

#include "dbf_model_int.h"

__extension__ typedef __int128 dbf_i128;
__extension__ typedef unsigned __int128 dbf_u128;

#define PAGE_BYTES 4096u
#define PAGE_BUCKETS 4096u
#define NUM_RINGS 4
#define MAX_SCRATCH 5

enum {
    OP_FENCE = 0x01,
    OP_LOAD = 0x02,
    OP_STORE = 0x03,
    OP_LOAD2D = 0x04,
    OP_STORE2D = 0x05,
    OP_MODLOAD = 0x08,
    OP_NTT = 0x10,
    OP_INTT = 0x11,
    OP_ADD = 0x20,
    OP_SUB = 0x21,
    OP_MUL = 0x22,
    OP_MAC = 0x23,
    OP_SMUL = 0x24,
    OP_RESCALE = 0x25,
    OP_KSIP = 0x26,
    OP_ROWLOAD = 0x30,
    OP_BCONV = 0x31,
    OP_MATMUL = 0x32,
    OP_AUTO = 0x40,
    OP_KEYEXP = 0x50,
    OP_P2LIFT = 0x60,
    OP_P2RECOVER = 0x61,
    OP_SEND = 0x70,
    OP_RECV = 0x71
};

enum {
    UNIT_CP = 0,
    UNIT_MEM = 1,
    UNIT_NTT = 2,
    UNIT_EWU = 3,
    UNIT_MSA = 4,
    UNIT_AUT = 5,
    UNIT_KXU = 6,
    UNIT_P2U = 7,
    UNIT_XCH = 8
};

enum { USE_LOGN = 1, USE_MOD = 2, USE_ACC = 4, USE_FORM = 8, USE_SPLIT = 16 };

enum { ROLE_ALONE, ROLE_PRODUCER, ROLE_CONSUMER };

typedef struct mem_page {
    uint64_t base;
    struct mem_page *next;
    uint8_t data[PAGE_BYTES];
    uint8_t defined[PAGE_BYTES];
} mem_page;

typedef struct {
    uint64_t base;
    uint64_t len;
    int resp;
    int write_only;
} mem_fault;

/* a failed store that a younger overlapping load waited for */
typedef struct {
    uint64_t base;
    uint64_t len;
    int status;
} failed_store;

typedef struct xch_limb {
    uint32_t peer;
    uint32_t tag;
    size_t count;
    uint32_t *words;
    uint8_t *defined;
    struct xch_limb *next;
} xch_limb;

typedef struct xch_fault {
    uint32_t peer;
    uint32_t tag;
    int status;
    struct xch_fault *next;
} xch_fault;

typedef struct {
    int loaded;
    uint32_t q;
    uint32_t root;
    uint32_t root_inv;
    int valuation;
} mod_entry;

typedef struct {
    uint32_t words[8];
    int opcode;
    int chain;
    int acc;
    int form;
    int split;
    int csel;
    int logn;
    int mod;
    uint32_t dst0;
    uint32_t dst1;
    uint32_t src0;
    uint32_t src1;
    uint32_t src2;
    uint64_t addr;
    uint32_t imm;
    uint32_t aux;
} instr_t;

typedef struct {
    uint64_t first_row;
    uint64_t rows;
} span_t;

typedef struct {
    span_t reads[MAX_SCRATCH + 3];
    int num_reads;
    span_t writes[MAX_SCRATCH];
    int num_writes;
} access_t;

typedef struct {
    uint32_t *words;
    uint8_t *defined;
} limb_t;

struct dbf_model {
    int lanes;
    int log_lanes;
    int bank_depth;
    int array_rows;
    int array_cols;
    int rowreg_depth;
    int num_moduli;
    int logn_min;
    int logn_max;
    int rows_per_buffer;
    int num_buffers;
    int cluster_id;
    uint32_t units;

    uint32_t *spm;
    uint8_t *spm_defined;
    int32_t *rowreg;
    uint8_t *rowreg_defined;
    uint8_t *poison;
    mod_entry *mods;

    mem_page *pages[PAGE_BUCKETS];
    mem_fault *faults;
    size_t num_faults;
    int hold_failed_stores;
    failed_store *failed;
    size_t num_failed;

    int pending_valid[NUM_RINGS];
    uint32_t pending[NUM_RINGS][8];

    xch_limb *supply;
    xch_limb *sent;
    xch_fault *xch_faults;
    dbf_model *link;
};

/* modular arithmetic */

static uint32_t mul_mod(uint32_t a, uint32_t b, uint32_t q)
{
    return (uint32_t)((uint64_t)a * b % q);
}

static uint32_t add_mod(uint32_t a, uint32_t b, uint32_t q)
{
    uint64_t s = (uint64_t)a + b;

    return (uint32_t)(s >= q ? s - q : s);
}

static uint32_t sub_mod(uint32_t a, uint32_t b, uint32_t q)
{
    return a >= b ? a - b : (uint32_t)((uint64_t)a + q - b);
}

static uint32_t pow_mod(uint32_t base, uint64_t exponent, uint32_t q)
{
    uint32_t result = 1 % q;

    base %= q;
    while (exponent) {
        if (exponent & 1)
            result = mul_mod(result, base, q);
        base = mul_mod(base, base, q);
        exponent >>= 1;
    }
    return result;
}

static uint32_t inv_mod(uint32_t a, uint32_t q)
{
    int64_t t = 0;
    int64_t new_t = 1;
    int64_t r = q;
    int64_t new_r = a % q;

    while (new_r) {
        int64_t quotient = r / new_r;
        int64_t swap;

        swap = t - quotient * new_t;
        t = new_t;
        new_t = swap;
        swap = r - quotient * new_r;
        r = new_r;
        new_r = swap;
    }
    if (t < 0)
        t += q;
    return (uint32_t)t;
}

static uint32_t reduce_signed(dbf_i128 value, uint32_t q)
{
    dbf_i128 r = value % (dbf_i128)q;

    if (r < 0)
        r += q;
    return (uint32_t)r;
}

static uint32_t pow2_mod(unsigned exponent, uint32_t q)
{
    return pow_mod(2, exponent, q);
}

static int bit_length(uint32_t v)
{
    int n = 0;

    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

/* instruction fields */

static uint64_t field(const uint32_t w[8], unsigned lo, unsigned width)
{
    uint64_t value = 0;
    unsigned i;

    for (i = 0; i < width; i++) {
        unsigned bit = lo + i;

        value |= (uint64_t)((w[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
}

static void decode_fields(instr_t *x, const uint32_t w[8])
{
    memcpy(x->words, w, sizeof x->words);
    x->opcode = (int)field(w, 0, 8);
    x->chain = (int)field(w, 8, 1);
    x->acc = (int)field(w, 9, 1);
    x->form = (int)field(w, 10, 1);
    x->split = (int)field(w, 11, 1);
    x->csel = (int)field(w, 12, 2);
    x->logn = (int)field(w, 32, 5);
    x->mod = (int)field(w, 40, 6);
    x->dst0 = (uint32_t)field(w, 48, 16);
    x->dst1 = (uint32_t)field(w, 64, 16);
    x->src0 = (uint32_t)field(w, 80, 16);
    x->src1 = (uint32_t)field(w, 96, 16);
    x->src2 = (uint32_t)field(w, 112, 16);
    x->addr = field(w, 128, 64);
    x->imm = (uint32_t)field(w, 192, 32);
    x->aux = (uint32_t)field(w, 224, 32);
}

static int reserved_bits(const uint32_t w[8])
{
    return field(w, 14, 2) || field(w, 37, 3) || field(w, 46, 2);
}

static int unit_of(int opcode)
{
    switch (opcode) {
    case OP_FENCE:
        return UNIT_CP;
    case OP_LOAD:
    case OP_STORE:
    case OP_LOAD2D:
    case OP_STORE2D:
    case OP_MODLOAD:
        return UNIT_MEM;
    case OP_NTT:
    case OP_INTT:
        return UNIT_NTT;
    case OP_ADD:
    case OP_SUB:
    case OP_MUL:
    case OP_MAC:
    case OP_SMUL:
    case OP_RESCALE:
    case OP_KSIP:
        return UNIT_EWU;
    case OP_ROWLOAD:
    case OP_BCONV:
    case OP_MATMUL:
        return UNIT_MSA;
    case OP_AUTO:
        return UNIT_AUT;
    case OP_KEYEXP:
        return UNIT_KXU;
    case OP_P2LIFT:
    case OP_P2RECOVER:
        return UNIT_P2U;
    case OP_SEND:
    case OP_RECV:
        return UNIT_XCH;
    default:
        return -1;
    }
}

static int fields_used(int opcode)
{
    switch (opcode) {
    case OP_LOAD:
    case OP_STORE:
    case OP_SEND:
    case OP_RECV:
        return USE_LOGN;
    case OP_MODLOAD:
        return USE_MOD;
    case OP_NTT:
    case OP_INTT:
    case OP_ADD:
    case OP_SUB:
    case OP_MUL:
    case OP_MAC:
    case OP_SMUL:
    case OP_RESCALE:
    case OP_KEYEXP:
    case OP_P2LIFT:
    case OP_P2RECOVER:
        return USE_LOGN | USE_MOD;
    case OP_KSIP:
        return USE_LOGN | USE_MOD | USE_ACC;
    case OP_BCONV:
    case OP_MATMUL:
        return USE_LOGN | USE_MOD | USE_SPLIT;
    case OP_AUTO:
        return USE_LOGN | USE_MOD | USE_FORM;
    default:
        return 0;
    }
}

static int is_elementwise(int opcode)
{
    return unit_of(opcode) == UNIT_EWU;
}

/* sources read, as a bit mask of SRC0, SRC1, SRC2 */
static int sources_read(int opcode)
{
    switch (opcode) {
    case OP_STORE:
    case OP_STORE2D:
    case OP_NTT:
    case OP_INTT:
    case OP_SMUL:
    case OP_ROWLOAD:
    case OP_BCONV:
    case OP_MATMUL:
    case OP_AUTO:
    case OP_KEYEXP:
    case OP_P2LIFT:
    case OP_P2RECOVER:
    case OP_SEND:
        return 1;
    case OP_ADD:
    case OP_SUB:
    case OP_MUL:
    case OP_RESCALE:
        return 3;
    case OP_MAC:
    case OP_KSIP:
        return 7;
    default:
        return 0;
    }
}

/* layout helpers */

static uint64_t limb_buffers(const dbf_model *m, int logn)
{
    if (logn <= m->logn_min)
        return 1;
    return (uint64_t)1 << (logn - m->logn_min);
}

static uint64_t limb_rows(const dbf_model *m, int logn)
{
    return limb_buffers(m, logn) * (uint64_t)m->rows_per_buffer;
}

static uint64_t buffer_row(const dbf_model *m, uint32_t buffer)
{
    return (uint64_t)buffer * m->rows_per_buffer;
}

static int scratch_count(int beta, int logn)
{
    int count = 1;

    while (31 * count <= 2 * beta + logn + 1)
        count++;
    return count;
}

static size_t word_index(const dbf_model *m, uint64_t row, uint32_t lane)
{
    return (size_t)row * (size_t)m->lanes + lane;
}

static limb_t limb_alloc(size_t n)
{
    limb_t l;

    l.words = calloc(n, sizeof *l.words);
    l.defined = calloc(n, 1);
    return l;
}

static void limb_free(limb_t *l)
{
    free(l->words);
    free(l->defined);
    l->words = NULL;
    l->defined = NULL;
}

/* coefficient n sits in row n mod R at lane n div R */
static void limb_gather(const dbf_model *m, uint32_t buffer, int logn, limb_t *l)
{
    uint64_t rows = limb_rows(m, logn);
    uint64_t first = buffer_row(m, buffer);
    size_t n = (size_t)rows * m->lanes;
    size_t i;

    for (i = 0; i < n; i++) {
        size_t w = word_index(m, first + i % rows, (uint32_t)(i / rows));

        l->words[i] = m->spm[w];
        l->defined[i] = m->spm_defined[w];
    }
}

static void limb_scatter(dbf_model *m, uint32_t buffer, int logn, const limb_t *l)
{
    uint64_t rows = limb_rows(m, logn);
    uint64_t first = buffer_row(m, buffer);
    size_t n = (size_t)rows * m->lanes;
    size_t i;

    for (i = 0; i < n; i++) {
        size_t w = word_index(m, first + i % rows, (uint32_t)(i / rows));

        m->spm[w] = l->words[i];
        m->spm_defined[w] = l->defined[i];
    }
}

static void rows_undefine(dbf_model *m, uint64_t first_row, uint64_t rows)
{
    memset(m->spm_defined + word_index(m, first_row, 0), 0, (size_t)rows * m->lanes);
}

static void rows_poison(dbf_model *m, uint64_t first_row, uint64_t rows, int value)
{
    uint64_t b;

    for (b = first_row / m->rows_per_buffer; b <= (first_row + rows - 1) / m->rows_per_buffer; b++)
        m->poison[b] = (uint8_t)value;
}

static int rows_poisoned(const dbf_model *m, uint64_t first_row, uint64_t rows)
{
    uint64_t b;

    for (b = first_row / m->rows_per_buffer; b <= (first_row + rows - 1) / m->rows_per_buffer; b++)
        if (m->poison[b])
            return 1;
    return 0;
}

static int all_defined(const uint8_t *defined, size_t n)
{
    size_t i;

    for (i = 0; i < n; i++)
        if (!defined[i])
            return 0;
    return 1;
}

/* memory image */

static mem_page *page_find(const dbf_model *m, uint64_t base)
{
    mem_page *p = m->pages[(base / PAGE_BYTES) % PAGE_BUCKETS];

    while (p && p->base != base)
        p = p->next;
    return p;
}

static mem_page *page_get(dbf_model *m, uint64_t base)
{
    mem_page *p = page_find(m, base);
    size_t bucket = (size_t)((base / PAGE_BYTES) % PAGE_BUCKETS);

    if (p)
        return p;
    p = calloc(1, sizeof *p);
    p->base = base;
    memset(p->defined, 1, sizeof p->defined);
    p->next = m->pages[bucket];
    m->pages[bucket] = p;
    return p;
}

static void mem_store(dbf_model *m, uint64_t addr, const uint8_t *data, const uint8_t *defined,
                      size_t len)
{
    size_t i;

    for (i = 0; i < len; i++) {
        uint64_t a = addr + i;
        mem_page *p = page_get(m, a & ~(uint64_t)(PAGE_BYTES - 1));

        p->data[a % PAGE_BYTES] = data[i];
        p->defined[a % PAGE_BYTES] = defined ? defined[i] : 1;
    }
}

static void mem_fetch(const dbf_model *m, uint64_t addr, uint8_t *data, uint8_t *defined,
                      size_t len)
{
    size_t i;

    for (i = 0; i < len; i++) {
        uint64_t a = addr + i;
        const mem_page *p = page_find(m, a & ~(uint64_t)(PAGE_BYTES - 1));

        data[i] = p ? p->data[a % PAGE_BYTES] : 0;
        if (defined)
            defined[i] = p ? p->defined[a % PAGE_BYTES] : 1;
    }
}

/* worst response of the faults that one burst touches */
static int burst_resp(const dbf_model *m, uint64_t addr, uint64_t len, int write)
{
    int resp = DBF_RESP_OKAY;
    size_t i;

    for (i = 0; i < m->num_faults; i++) {
        const mem_fault *f = &m->faults[i];

        if (f->write_only && !write)
            continue;
        if (addr < f->base + f->len && f->base < addr + len) {
            if (f->resp == DBF_RESP_SLVERR)
                resp = DBF_RESP_SLVERR;
            else if (resp == DBF_RESP_OKAY)
                resp = f->resp;
        }
    }
    return resp;
}

static int worse_resp(int a, int b)
{
    if (a == DBF_RESP_SLVERR || b == DBF_RESP_SLVERR)
        return DBF_RESP_SLVERR;
    return a != DBF_RESP_OKAY ? a : b;
}

static int resp_status(int resp)
{
    if (resp == DBF_RESP_SLVERR)
        return DBF_ST_AXI_SLVERR;
    if (resp == DBF_RESP_DECERR)
        return DBF_ST_AXI_DECERR;
    return DBF_ST_OK;
}

static int failed_store_status(const dbf_model *m, uint64_t addr, uint64_t len)
{
    size_t i;

    for (i = 0; i < m->num_failed; i++) {
        const failed_store *f = &m->failed[i];

        if (addr < f->base + f->len && f->base < addr + len)
            return f->status;
    }
    return DBF_ST_OK;
}

static void failed_store_add(dbf_model *m, uint64_t addr, uint64_t len, int status)
{
    m->failed = realloc(m->failed, (m->num_failed + 1) * sizeof *m->failed);
    m->failed[m->num_failed].base = addr;
    m->failed[m->num_failed].len = len;
    m->failed[m->num_failed].status = status;
    m->num_failed++;
}

/* a transfer is cut into bursts of 1 KiB, or one burst when shorter */
static int transfer_resp(const dbf_model *m, uint64_t addr, uint64_t len, int write)
{
    int resp = DBF_RESP_OKAY;
    uint64_t offset;

    for (offset = 0; offset < len; offset += 1024) {
        uint64_t burst = len - offset < 1024 ? len - offset : 1024;

        resp = worse_resp(resp, burst_resp(m, addr + offset, burst, write));
    }
    return resp;
}

static void transfer_write(dbf_model *m, uint64_t addr, const uint8_t *data, const uint8_t *defined,
                           uint64_t len)
{
    uint64_t offset;

    for (offset = 0; offset < len; offset += 1024) {
        uint64_t burst = len - offset < 1024 ? len - offset : 1024;

        if (burst_resp(m, addr + offset, burst, 1) == DBF_RESP_OKAY)
            mem_store(m, addr + offset, data + offset, defined + offset, (size_t)burst);
    }
}

/* spm rows to memory bytes */
static void rows_to_bytes(const dbf_model *m, uint64_t first_row, uint64_t rows, uint8_t *data,
                          uint8_t *defined)
{
    size_t n = (size_t)rows * m->lanes;
    size_t base = word_index(m, first_row, 0);
    size_t i;
    int k;

    for (i = 0; i < n; i++) {
        for (k = 0; k < 4; k++) {
            data[4 * i + k] = (uint8_t)(m->spm[base + i] >> (8 * k));
            defined[4 * i + k] = m->spm_defined[base + i];
        }
    }
}

static void bytes_to_rows(dbf_model *m, uint64_t first_row, uint64_t rows, const uint8_t *data,
                          const uint8_t *defined)
{
    size_t n = (size_t)rows * m->lanes;
    size_t base = word_index(m, first_row, 0);
    size_t i;

    for (i = 0; i < n; i++) {
        m->spm[base + i] = (uint32_t)data[4 * i] | (uint32_t)data[4 * i + 1] << 8 |
                           (uint32_t)data[4 * i + 2] << 16 | (uint32_t)data[4 * i + 3] << 24;
        m->spm_defined[base + i] = (uint8_t)(defined[4 * i] && defined[4 * i + 1] &&
                                             defined[4 * i + 2] && defined[4 * i + 3]);
    }
}

/* construction */

dbf_model *dbf_model_new(int lanes, int bank_depth, int array_rows, int array_cols,
                         int rowreg_depth, int num_moduli)
{
    dbf_model *m;
    size_t words;

    if (lanes < 8 || (lanes & (lanes - 1)) || bank_depth < lanes / 8 || array_rows < 2 ||
        lanes % array_rows || num_moduli < 1 || num_moduli > 64 || rowreg_depth < 1)
        return NULL;

    m = calloc(1, sizeof *m);
    m->lanes = lanes;
    while ((1 << m->log_lanes) < lanes)
        m->log_lanes++;
    m->bank_depth = bank_depth;
    m->array_rows = array_rows;
    m->array_cols = array_cols;
    m->rowreg_depth = rowreg_depth;
    m->num_moduli = num_moduli;
    m->logn_max = 2 * m->log_lanes;
    m->logn_min = m->logn_max - 3;
    m->rows_per_buffer = lanes / 8;
    m->num_buffers = 8 * bank_depth / lanes;
    m->units = 0x1ff;

    words = (size_t)bank_depth * lanes;
    m->spm = calloc(words, sizeof *m->spm);
    m->spm_defined = calloc(words, 1);
    m->rowreg = calloc((size_t)array_rows * rowreg_depth, sizeof *m->rowreg);
    m->rowreg_defined = calloc((size_t)array_rows * rowreg_depth, 1);
    m->poison = calloc((size_t)m->num_buffers, 1);
    m->mods = calloc((size_t)num_moduli, sizeof *m->mods);
    return m;
}

static void xch_list_free(xch_limb *l)
{
    while (l) {
        xch_limb *next = l->next;

        free(l->words);
        free(l->defined);
        free(l);
        l = next;
    }
}

void dbf_model_free(dbf_model *m)
{
    size_t i;
    xch_fault *f;

    if (!m)
        return;
    for (i = 0; i < PAGE_BUCKETS; i++) {
        mem_page *p = m->pages[i];

        while (p) {
            mem_page *next = p->next;

            free(p);
            p = next;
        }
    }
    xch_list_free(m->supply);
    xch_list_free(m->sent);
    f = m->xch_faults;
    while (f) {
        xch_fault *next = f->next;

        free(f);
        f = next;
    }
    if (m->link && m->link->link == m)
        m->link->link = NULL;
    free(m->faults);
    free(m->failed);
    free(m->spm);
    free(m->spm_defined);
    free(m->rowreg);
    free(m->rowreg_defined);
    free(m->poison);
    free(m->mods);
    free(m);
}

void dbf_model_set_cluster_id(dbf_model *m, int cluster_id)
{
    m->cluster_id = cluster_id & 3;
}

void dbf_model_set_units(dbf_model *m, uint32_t units_present)
{
    m->units = units_present | 1;
}

void dbf_model_mem_write(dbf_model *m, uint64_t addr, const uint8_t *data, size_t len)
{
    mem_store(m, addr, data, NULL, len);
}

void dbf_model_mem_read(const dbf_model *m, uint64_t addr, uint8_t *data, size_t len)
{
    mem_fetch(m, addr, data, NULL, len);
}

int dbf_model_mem_defined(const dbf_model *m, uint64_t addr, size_t len)
{
    uint8_t data;
    uint8_t defined;
    size_t i;

    for (i = 0; i < len; i++) {
        mem_fetch(m, addr + i, &data, &defined, 1);
        if (!defined)
            return 0;
    }
    return 1;
}

static void mem_fault_add(dbf_model *m, uint64_t base, uint64_t len, int resp, int write_only)
{
    m->faults = realloc(m->faults, (m->num_faults + 1) * sizeof *m->faults);
    m->faults[m->num_faults].base = base;
    m->faults[m->num_faults].len = len;
    m->faults[m->num_faults].resp = resp;
    m->faults[m->num_faults].write_only = write_only;
    m->num_faults++;
}

void dbf_model_mem_error(dbf_model *m, uint64_t base, uint64_t len, int resp)
{
    mem_fault_add(m, base, len, resp, 0);
}

/* a range that answers writes with an error and reads normally */
void dbf_model_mem_write_error(dbf_model *m, uint64_t base, uint64_t len, int resp)
{
    mem_fault_add(m, base, len, resp, 1);
}

void dbf_model_mem_error_clear(dbf_model *m)
{
    free(m->faults);
    m->faults = NULL;
    m->num_faults = 0;
}

/*
 * A load takes the status of an older overlapping store that fails only if
 * it entered the window before the store left it. The model runs in window
 * order and sees no cycles, so the caller sets hold while it runs the loads
 * that entered in time. While hold is set, a failed store's range is kept
 * and every later load, LOAD2D or MODLOAD that overlaps it takes the store's
 * status without reading memory. Clearing hold forgets the kept ranges.
 */
void dbf_model_mem_hold_failed_stores(dbf_model *m, int hold)
{
    m->hold_failed_stores = hold;
    if (!hold) {
        free(m->failed);
        m->failed = NULL;
        m->num_failed = 0;
    }
}

uint32_t dbf_model_spm_read(const dbf_model *m, uint32_t row, uint32_t lane)
{
    if (row >= (uint32_t)m->bank_depth || lane >= (uint32_t)m->lanes)
        return 0;
    return m->spm[word_index(m, row, lane)];
}

void dbf_model_spm_write(dbf_model *m, uint32_t row, uint32_t lane, uint32_t word)
{
    if (row >= (uint32_t)m->bank_depth || lane >= (uint32_t)m->lanes)
        return;
    m->spm[word_index(m, row, lane)] = word;
    m->spm_defined[word_index(m, row, lane)] = 1;
}

int dbf_model_spm_defined(const dbf_model *m, uint32_t row)
{
    if (row >= (uint32_t)m->bank_depth)
        return 0;
    return all_defined(m->spm_defined + word_index(m, row, 0), (size_t)m->lanes);
}

int dbf_model_spm_word_defined(const dbf_model *m, uint32_t row, uint32_t lane)
{
    if (row >= (uint32_t)m->bank_depth || lane >= (uint32_t)m->lanes)
        return 0;
    return m->spm_defined[word_index(m, row, lane)];
}

uint32_t dbf_model_rowreg_read(const dbf_model *m, uint32_t array_row, uint32_t word)
{
    if (array_row >= (uint32_t)m->array_rows || word >= (uint32_t)m->rowreg_depth)
        return 0;
    return (uint32_t)m->rowreg[(size_t)array_row * m->rowreg_depth + word];
}

int dbf_model_mod_loaded(const dbf_model *m, uint32_t index)
{
    return index < (uint32_t)m->num_moduli && m->mods[index].loaded;
}

uint32_t dbf_model_mod_q(const dbf_model *m, uint32_t index)
{
    return dbf_model_mod_loaded(m, index) ? m->mods[index].q : 0;
}

int dbf_model_poisoned(const dbf_model *m, uint32_t buffer)
{
    return buffer < (uint32_t)m->num_buffers && m->poison[buffer];
}

void dbf_model_reset(dbf_model *m, int soft)
{
    size_t words = (size_t)m->bank_depth * m->lanes;

    (void)soft;
    memset(m->spm_defined, 0, words);
    memset(m->rowreg_defined, 0, (size_t)m->array_rows * m->rowreg_depth);
    memset(m->poison, 0, (size_t)m->num_buffers);
    memset(m->mods, 0, (size_t)m->num_moduli * sizeof *m->mods);
    memset(m->pending_valid, 0, sizeof m->pending_valid);
}

/* operand spans */

static void add_span(span_t *list, int *count, uint64_t first_row, uint64_t rows)
{
    list[*count].first_row = first_row;
    list[*count].rows = rows;
    (*count)++;
}

static void limb_span(const dbf_model *m, span_t *list, int *count, uint32_t buffer, int logn,
                      uint64_t limbs)
{
    add_span(list, count, buffer_row(m, buffer), limbs * limb_rows(m, logn));
}

static int beta_of(const instr_t *x)
{
    return (int)(x->imm & 63);
}

/* the buffers an instruction reads and writes, less a streamed source or an unwritten result */
static void operand_spans(const dbf_model *m, const instr_t *x, int role, access_t *a)
{
    uint64_t rows = x->imm & 0xffff;
    uint64_t k = x->imm & 0xffff;
    uint64_t count = x->imm >> 16;
    int streamed = role == ROLE_CONSUMER ? x->csel : -1;
    int reads = sources_read(x->opcode);

    a->num_reads = 0;
    a->num_writes = 0;

    switch (x->opcode) {
    case OP_LOAD:
    case OP_RECV:
        limb_span(m, a->writes, &a->num_writes, x->dst0, x->logn, 1);
        break;
    case OP_STORE:
    case OP_SEND:
        limb_span(m, a->reads, &a->num_reads, x->src0, x->logn, 1);
        break;
    case OP_LOAD2D:
        add_span(a->writes, &a->num_writes, buffer_row(m, x->dst0), rows);
        break;
    case OP_STORE2D:
    case OP_ROWLOAD:
        add_span(a->reads, &a->num_reads, buffer_row(m, x->src0), rows);
        break;
    case OP_BCONV:
        limb_span(m, a->reads, &a->num_reads, x->src0, x->logn, k);
        limb_span(m, a->writes, &a->num_writes, x->dst0, x->logn, count);
        break;
    case OP_MATMUL:
        add_span(a->reads, &a->num_reads, buffer_row(m, x->src0), k);
        add_span(a->writes, &a->num_writes, buffer_row(m, x->dst0), count);
        break;
    case OP_KEYEXP:
        add_span(a->reads, &a->num_reads, buffer_row(m, x->src0), 1);
        limb_span(m, a->writes, &a->num_writes, x->dst0, x->logn, 1);
        break;
    case OP_P2LIFT:
        limb_span(m, a->reads, &a->num_reads, x->src0, x->logn, 1);
        limb_span(m, a->writes, &a->num_writes, x->dst0, x->logn,
                  (uint64_t)scratch_count(beta_of(x), x->logn));
        break;
    case OP_P2RECOVER:
        if (streamed != 0)
            limb_span(m, a->reads, &a->num_reads, x->src0, x->logn,
                      (uint64_t)scratch_count(beta_of(x), x->logn));
        limb_span(m, a->writes, &a->num_writes, x->dst0, x->logn, 1);
        break;
    case OP_NTT:
    case OP_INTT:
    case OP_AUTO:
    case OP_ADD:
    case OP_SUB:
    case OP_MUL:
    case OP_MAC:
    case OP_SMUL:
    case OP_RESCALE:
    case OP_KSIP:
        if ((reads & 1) && streamed != 0)
            limb_span(m, a->reads, &a->num_reads, x->src0, x->logn, 1);
        if ((reads & 2) && streamed != 1)
            limb_span(m, a->reads, &a->num_reads, x->src1, x->logn, 1);
        if ((reads & 4) && streamed != 2)
            limb_span(m, a->reads, &a->num_reads, x->src2, x->logn, 1);
        if (x->opcode == OP_KSIP && x->acc) {
            limb_span(m, a->reads, &a->num_reads, x->dst0, x->logn, 1);
            limb_span(m, a->reads, &a->num_reads, x->dst1, x->logn, 1);
        }
        limb_span(m, a->writes, &a->num_writes, x->dst0, x->logn, 1);
        if (x->opcode == OP_KSIP)
            limb_span(m, a->writes, &a->num_writes, x->dst1, x->logn, 1);
        break;
    default:
        break;
    }

    if (role == ROLE_PRODUCER)
        a->num_writes = 0;
}

static int spans_overlap(const span_t *a, const span_t *b)
{
    return a->first_row < b->first_row + b->rows && b->first_row < a->first_row + a->rows;
}

/* decode checks */

/*
 * A lift or recovery may share buffers with its source only limb for limb:
 * the single limb must sit exactly on one limb of the m-limb group.
 */
static int p2_overlap(const dbf_model *m, const instr_t *x, const access_t *a)
{
    uint64_t limb = limb_rows(m, x->logn);
    const span_t *group;
    const span_t *single;

    if (a->num_reads == 0 || a->num_writes == 0 || !spans_overlap(&a->writes[0], &a->reads[0]))
        return 0;
    group = x->opcode == OP_P2LIFT ? &a->writes[0] : &a->reads[0];
    single = x->opcode == OP_P2LIFT ? &a->reads[0] : &a->writes[0];
    if (single->first_row < group->first_row)
        return 1;
    return (single->first_row - group->first_row) % limb != 0;
}

static int mod_ok(const dbf_model *m, int index)
{
    return index < m->num_moduli && m->mods[index].loaded;
}

static uint64_t moduli_used(const dbf_model *m, const instr_t *x, int *first)
{
    *first = x->mod;
    switch (x->opcode) {
    case OP_BCONV:
        return x->imm >> 16;
    case OP_P2LIFT:
    case OP_P2RECOVER:
        return (uint64_t)scratch_count(beta_of(x), x->logn);
    default:
        (void)m;
        return (fields_used(x->opcode) & USE_MOD) ? 1 : 0;
    }
}

static int check_fields(const dbf_model *m, const instr_t *x, int role)
{
    int used = fields_used(x->opcode);
    int first_mod;
    uint64_t num_mods = moduli_used(m, x, &first_mod);
    uint64_t group = (uint64_t)(m->lanes / m->array_rows);

    if (reserved_bits(x->words))
        return 1;
    if ((x->acc && !(used & USE_ACC)) || (x->form && !(used & USE_FORM)) ||
        (x->split && !(used & USE_SPLIT)) || (x->logn && !(used & USE_LOGN)) ||
        (x->mod && !(used & USE_MOD)))
        return 1;
    if (x->csel && role != ROLE_CONSUMER)
        return 1;
    if ((used & USE_MOD) &&
        (uint64_t)first_mod + (num_mods ? num_mods : 1) > (uint64_t)m->num_moduli)
        return 1;

    switch (x->opcode) {
    case OP_LOAD:
    case OP_STORE:
        return x->addr % 1024 != 0;
    case OP_LOAD2D:
    case OP_STORE2D:
        return (x->imm & 0xffff) == 0 || x->addr % 1024 != 0 || x->aux % 1024 != 0;
    case OP_MODLOAD:
        return x->addr % 64 != 0;
    case OP_RESCALE:
        return (int)(x->aux & 63) >= m->num_moduli;
    case OP_ROWLOAD:
        return (x->imm & 0xffff) == 0 ||
               (uint64_t)(x->aux & 0xffff) + (uint64_t)(x->imm & 0xffff) * group >
                   (uint64_t)m->rowreg_depth;
    case OP_BCONV:
    case OP_MATMUL:
        return (x->imm >> 16) == 0;
    case OP_AUTO:
        return (x->imm & 1) == 0 || (uint64_t)x->imm >= ((uint64_t)2 << x->logn);
    default:
        return 0;
    }
}

static int decode_one(const dbf_model *m, const instr_t *x, int role)
{
    int used;
    access_t a;
    int i;
    int j;
    int first_mod;
    uint64_t num_mods;

    if (unit_of(x->opcode) < 0)
        return DBF_ST_ILLEGAL_OPCODE;
    if (check_fields(m, x, role))
        return DBF_ST_ILLEGAL_FIELD;

    used = fields_used(x->opcode);
    operand_spans(m, x, role, &a);
    for (i = 0; i < a.num_reads; i++)
        if (a.reads[i].first_row + a.reads[i].rows > (uint64_t)m->bank_depth)
            return DBF_ST_BUFFER_RANGE;
    for (i = 0; i < a.num_writes; i++)
        if (a.writes[i].first_row + a.writes[i].rows > (uint64_t)m->bank_depth)
            return DBF_ST_BUFFER_RANGE;

    if ((used & USE_LOGN) && x->opcode != OP_MATMUL &&
        (x->logn < m->logn_min || x->logn > m->logn_max))
        return DBF_ST_LOGN_RANGE;

    num_mods = moduli_used(m, x, &first_mod);
    if (x->opcode != OP_MODLOAD) {
        uint64_t k;

        for (k = 0; k < num_mods; k++)
            if (!mod_ok(m, first_mod + (int)k))
                return DBF_ST_MOD_NOT_LOADED;
        if (x->opcode == OP_RESCALE && !mod_ok(m, (int)(x->aux & 63)))
            return DBF_ST_MOD_NOT_LOADED;
    }

    if ((x->opcode == OP_NTT || x->opcode == OP_INTT) && x->logn + 1 > m->mods[x->mod].valuation)
        return DBF_ST_MOD_ROOT;

    if (x->opcode == OP_BCONV || x->opcode == OP_MATMUL) {
        uint64_t k = x->imm & 0xffff;
        uint64_t count = x->imm >> 16;
        uint64_t per_row = (uint64_t)(x->split ? m->array_rows / 2 : m->array_rows);
        uint64_t lo = x->opcode == OP_BCONV ? 1 : 64;
        uint64_t hi = x->opcode == OP_BCONV ? 15 : 4608;
        dbf_u128 bound;

        if (k < lo || k > hi || (count + per_row - 1) / per_row * k > (uint64_t)m->rowreg_depth)
            return DBF_ST_K_RANGE;
        bound = (dbf_u128)k * (uint32_t)x->addr * (uint32_t)(x->addr >> 32);
        if (bound >= (dbf_u128)1 << 71)
            return DBF_ST_OVERFLOW_BOUND;
    }

    if ((x->opcode == OP_P2LIFT || x->opcode == OP_P2RECOVER) && beta_of(x) > 31)
        return DBF_ST_BETA_RANGE;

    if (x->opcode == OP_AUTO || x->opcode == OP_BCONV || x->opcode == OP_MATMUL) {
        for (i = 0; i < a.num_writes; i++)
            for (j = 0; j < a.num_reads; j++)
                if (spans_overlap(&a.writes[i], &a.reads[j]))
                    return DBF_ST_OVERLAP;
    }
    if ((x->opcode == OP_P2LIFT || x->opcode == OP_P2RECOVER) && p2_overlap(m, x, &a))
        return DBF_ST_OVERLAP;
    if (x->opcode == OP_KSIP && role != ROLE_PRODUCER && spans_overlap(&a.writes[0], &a.writes[1]))
        return DBF_ST_OVERLAP;

    return DBF_ST_OK;
}

static int chain_path_ok(int producer, int consumer)
{
    int p = unit_of(producer);

    if ((p == UNIT_NTT) && (is_elementwise(consumer) || consumer == OP_P2RECOVER))
        return 1;
    if (is_elementwise(producer) && producer != OP_KSIP &&
        (consumer == OP_NTT || consumer == OP_INTT))
        return 1;
    if (producer == OP_KEYEXP && is_elementwise(consumer) && consumer != OP_RESCALE)
        return 1;
    if (producer == OP_P2LIFT && consumer == OP_NTT)
        return 1;
    return 0;
}

static int p2_half_ok(const instr_t *x)
{
    if (x->opcode != OP_P2LIFT && x->opcode != OP_P2RECOVER)
        return 1;
    return beta_of(x) > 0 && scratch_count(beta_of(x), x->logn) == 1;
}

static int check_pair(const instr_t *producer, const instr_t *consumer)
{
    if (!chain_path_ok(producer->opcode, consumer->opcode))
        return 0;
    if (consumer->chain)
        return 0;
    if (producer->logn != consumer->logn)
        return 0;
    if (consumer->csel > 2 || !((sources_read(consumer->opcode) >> consumer->csel) & 1))
        return 0;
    if (!p2_half_ok(producer) || !p2_half_ok(consumer))
        return 0;
    return 1;
}

static int unit_present(const dbf_model *m, const instr_t *x)
{
    return (m->units >> unit_of(x->opcode)) & 1;
}

static int reads_poisoned(const dbf_model *m, const instr_t *x, int role)
{
    access_t a;
    int i;

    operand_spans(m, x, role, &a);
    for (i = 0; i < a.num_reads; i++)
        if (a.reads[i].rows && rows_poisoned(m, a.reads[i].first_row, a.reads[i].rows))
            return 1;
    return 0;
}

static void writes_finish(dbf_model *m, const instr_t *x, int role, int ok)
{
    access_t a;
    int i;

    operand_spans(m, x, role, &a);
    for (i = 0; i < a.num_writes; i++) {
        if (!a.writes[i].rows)
            continue;
        if (ok)
            rows_poison(m, a.writes[i].first_row, a.writes[i].rows, 0);
        else
            rows_undefine(m, a.writes[i].first_row, a.writes[i].rows);
    }
}

/* transforms */

static void cyclic_ntt(uint32_t *a, size_t n, uint32_t omega, uint32_t q)
{
    size_t i;
    size_t j = 0;
    size_t len;

    for (i = 1; i < n; i++) {
        size_t bit = n >> 1;

        while (j & bit) {
            j ^= bit;
            bit >>= 1;
        }
        j |= bit;
        if (i < j) {
            uint32_t t = a[i];

            a[i] = a[j];
            a[j] = t;
        }
    }

    for (len = 2; len <= n; len <<= 1) {
        uint32_t step = pow_mod(omega, n / len, q);
        uint32_t *powers = malloc(len / 2 * sizeof *powers);
        size_t start;

        powers[0] = 1 % q;
        for (i = 1; i < len / 2; i++)
            powers[i] = mul_mod(powers[i - 1], step, q);
        for (start = 0; start < n; start += len) {
            for (i = 0; i < len / 2; i++) {
                uint32_t u = a[start + i];
                uint32_t v = mul_mod(a[start + i + len / 2], powers[i], q);

                a[start + i] = add_mod(u, v, q);
                a[start + i + len / 2] = sub_mod(u, v, q);
            }
        }
        free(powers);
    }
}

static void transform(const dbf_model *m, const instr_t *x, const limb_t *in, limb_t *out)
{
    const mod_entry *e = &m->mods[x->mod];
    size_t n = (size_t)1 << x->logn;
    int width = e->valuation < 2 * m->log_lanes + 1 ? e->valuation : 2 * m->log_lanes + 1;
    uint64_t lift = (uint64_t)1 << (width - x->logn - 1);
    uint32_t q = e->q;
    uint32_t psi = pow_mod(e->root, lift, q);
    uint32_t psi_inv = pow_mod(e->root_inv, lift, q);
    uint32_t power = 1;
    size_t i;
    int defined = all_defined(in->defined, n);

    if (x->opcode == OP_NTT) {
        for (i = 0; i < n; i++) {
            out->words[i] = mul_mod(in->words[i] % q, power, q);
            power = mul_mod(power, psi, q);
        }
        cyclic_ntt(out->words, n, mul_mod(psi, psi, q), q);
    } else {
        uint32_t scale = inv_mod((uint32_t)(n % q), q);

        memcpy(out->words, in->words, n * sizeof *out->words);
        for (i = 0; i < n; i++)
            out->words[i] %= q;
        cyclic_ntt(out->words, n, mul_mod(psi_inv, psi_inv, q), q);
        power = scale;
        for (i = 0; i < n; i++) {
            out->words[i] = mul_mod(out->words[i], power, q);
            power = mul_mod(power, psi_inv, q);
        }
    }
    memset(out->defined, defined, n);
}

/* element-wise unit */

static int elementwise(const dbf_model *m, const instr_t *x, const limb_t *src, limb_t *out)
{
    uint32_t q = m->mods[x->mod].q;
    size_t n = (size_t)1 << x->logn;
    size_t i;

    if ((x->opcode == OP_SMUL || x->opcode == OP_RESCALE) && x->imm >= q)
        return DBF_ST_ILLEGAL_FIELD;

    for (i = 0; i < n; i++) {
        uint32_t a = src[0].words[i];
        uint32_t b = src[1].words[i];
        uint32_t c = src[2].words[i];
        uint8_t d = (uint8_t)(src[0].defined[i] && src[1].defined[i] && src[2].defined[i]);

        switch (x->opcode) {
        case OP_ADD:
            out[0].words[i] = add_mod(a % q, b % q, q);
            break;
        case OP_SUB:
            out[0].words[i] = sub_mod(a % q, b % q, q);
            break;
        case OP_MUL:
            out[0].words[i] = mul_mod(a, b, q);
            break;
        case OP_MAC:
            out[0].words[i] = add_mod(c % q, mul_mod(a, b, q), q);
            break;
        case OP_SMUL:
            out[0].words[i] = mul_mod(a, x->imm, q);
            break;
        case OP_RESCALE: {
            uint32_t p = m->mods[x->aux & 63].q;
            int64_t centered = b <= (p - 1) / 2 ? (int64_t)b : (int64_t)b - p;

            out[0].words[i] = mul_mod(sub_mod(a % q, reduce_signed(centered, q), q), x->imm, q);
            break;
        }
        case OP_KSIP: {
            uint32_t ab = mul_mod(a, b, q);
            uint32_t ac = mul_mod(a, c, q);

            if (x->acc) {
                out[0].words[i] = add_mod(src[3].words[i] % q, ab, q);
                out[1].words[i] = add_mod(src[4].words[i] % q, ac, q);
                d = (uint8_t)(d && src[3].defined[i] && src[4].defined[i]);
            } else {
                out[0].words[i] = ab;
                out[1].words[i] = ac;
            }
            out[1].defined[i] = d;
            break;
        }
        default:
            break;
        }
        out[0].defined[i] = d;
    }
    return DBF_ST_OK;
}

/* key expansion */

static void key_expand(const dbf_model *m, const instr_t *x, limb_t *out)
{
    uint32_t q = m->mods[x->mod].q;
    unsigned bits = (unsigned)bit_length(q) + 3;
    uint64_t limit = ((uint64_t)1 << bits) / q * q;
    uint64_t rows = limb_rows(m, x->logn);
    uint64_t seed_row = buffer_row(m, x->src0);
    uint8_t message[42];
    uint8_t defined = 1;
    uint64_t g;
    int i;

    for (i = 0; i < 8; i++) {
        uint32_t w = m->spm[word_index(m, seed_row, (uint32_t)i)];
        int k;

        defined = (uint8_t)(defined && m->spm_defined[word_index(m, seed_row, (uint32_t)i)]);
        for (k = 0; k < 4; k++)
            message[4 * i + k] = (uint8_t)(w >> (8 * k));
    }
    message[32] = (uint8_t)x->imm;
    message[33] = (uint8_t)(x->imm >> 8);
    message[34] = (uint8_t)(x->imm >> 16);
    message[35] = (uint8_t)(x->imm >> 24);
    for (i = 0; i < 4; i++)
        message[36 + i] = (uint8_t)(q >> (8 * i));

    for (g = 0; g < rows / 2; g++) {
        dbf_shake s;
        int kept = 0;

        message[40] = (uint8_t)g;
        message[41] = (uint8_t)(g >> 8);
        dbf_shake_init(&s, message, sizeof message);
        while (kept < 2 * m->lanes) {
            uint64_t candidate = dbf_shake_bits(&s, bits);

            if (candidate < limit) {
                uint64_t r = 2 * g + (uint64_t)(kept / m->lanes);
                size_t n = (size_t)(kept % m->lanes) * rows + r;

                out->words[n] = (uint32_t)(candidate % q);
                out->defined[n] = defined;
                kept++;
            }
        }
    }
}

/* power-of-two limbs */

static void p2_lift(const dbf_model *m, const instr_t *x, const limb_t *in, limb_t *out, int count)
{
    int beta = beta_of(x);
    size_t n = (size_t)1 << x->logn;
    uint64_t modulus = (uint64_t)1 << beta;
    size_t i;
    int k;

    for (k = 0; k < count; k++) {
        uint32_t p = m->mods[x->mod + k].q;

        for (i = 0; i < n; i++) {
            uint64_t a = in->words[i] & (modulus - 1);
            int64_t c = a < modulus / 2 ? (int64_t)a : (int64_t)a - (int64_t)modulus;

            out[k].words[i] = reduce_signed(c, p);
            out[k].defined[i] = in->defined[i];
        }
    }
}

static void p2_recover(const dbf_model *m, const instr_t *x, const limb_t *in, limb_t *out,
                       int count)
{
    int beta = beta_of(x);
    size_t n = (size_t)1 << x->logn;
    uint32_t primes[MAX_SCRATCH];
    uint32_t inverse[MAX_SCRATCH][MAX_SCRATCH];
    dbf_u128 product = 1;
    size_t i;
    int j;
    int k;

    for (k = 0; k < count; k++) {
        primes[k] = m->mods[x->mod + k].q;
        product *= primes[k];
    }
    for (k = 0; k < count; k++)
        for (j = 0; j < k; j++)
            inverse[j][k] = inv_mod(primes[j] % primes[k], primes[k]);

    for (i = 0; i < n; i++) {
        uint32_t digit[MAX_SCRATCH];
        dbf_u128 value = 0;
        dbf_u128 radix = 1;
        uint8_t defined = 1;

        /* mixed-radix digits */
        for (k = 0; k < count; k++) {
            uint32_t v = in[k].words[i] % primes[k];

            for (j = 0; j < k; j++)
                v = mul_mod(sub_mod(v, digit[j] % primes[k], primes[k]), inverse[j][k], primes[k]);
            digit[k] = v;
            defined = (uint8_t)(defined && in[k].defined[i]);
        }
        for (k = 0; k < count; k++) {
            value += radix * digit[k];
            radix *= primes[k];
        }

        if (2 * value > product)
            value -= product;
        out->words[i] = (uint32_t)((uint64_t)value & (((uint64_t)1 << beta) - 1));
        out->defined[i] = defined;
    }
}

/* array */

static void row_load(dbf_model *m, const instr_t *x)
{
    uint64_t rows = x->imm & 0xffff;
    uint64_t first = buffer_row(m, x->src0);
    int group = m->lanes / m->array_rows;
    uint64_t r;
    int b;

    for (r = 0; r < rows; r++) {
        for (b = 0; b < m->lanes; b++) {
            size_t target = (size_t)(b / group) * m->rowreg_depth + (x->aux & 0xffff) +
                            (size_t)r * group + (size_t)(b % group);
            size_t w = word_index(m, first + r, (uint32_t)b);

            m->rowreg[target] = (int32_t)m->spm[w];
            m->rowreg_defined[target] = m->spm_defined[w];
        }
    }
}

static int64_t magnitude(int64_t v)
{
    return v < 0 ? -v : v;
}

static void matrix_product(dbf_model *m, const instr_t *x)
{
    int bconv = x->opcode == OP_BCONV;
    uint64_t k = x->imm & 0xffff;
    uint64_t count = x->imm >> 16;
    uint64_t per_row = (uint64_t)(x->split ? m->array_rows / 2 : m->array_rows);
    uint64_t amax = (uint32_t)x->addr;
    uint64_t bmax = (uint32_t)(x->addr >> 32);
    size_t n = bconv ? (size_t)1 << x->logn : (size_t)m->lanes;
    limb_t *src = calloc((size_t)k, sizeof *src);
    limb_t result = limb_alloc(n);
    int in_bounds = 1;
    uint64_t i;
    uint64_t j;
    size_t e;

    /* gather operands by position */
    for (j = 0; j < k; j++) {
        src[j] = limb_alloc(n);
        if (bconv) {
            limb_gather(m, (uint32_t)(x->src0 + j * limb_buffers(m, x->logn)), x->logn, &src[j]);
        } else {
            size_t w = word_index(m, buffer_row(m, x->src0) + j, 0);

            memcpy(src[j].words, m->spm + w, n * sizeof *src[j].words);
            memcpy(src[j].defined, m->spm_defined + w, n);
        }
        for (e = 0; e < n; e++)
            if ((uint64_t)magnitude((int32_t)src[j].words[e]) > amax)
                in_bounds = 0;
    }

    for (i = 0; i < count && in_bounds; i++)
        for (j = 0; j < k; j++) {
            size_t slot = (size_t)(i % per_row) * m->rowreg_depth + (size_t)((i / per_row) * k + j);

            if ((uint64_t)magnitude(m->rowreg[slot]) > bmax)
                in_bounds = 0;
        }

    for (i = 0; i < count; i++) {
        uint32_t q = m->mods[bconv ? x->mod + (int)i : x->mod].q;
        uint32_t r_inv = inv_mod(pow2_mod(64, q), q);

        for (e = 0; e < n; e++) {
            dbf_i128 sum = 0;
            uint8_t defined = (uint8_t)in_bounds;

            for (j = 0; j < k; j++) {
                size_t slot =
                    (size_t)(i % per_row) * m->rowreg_depth + (size_t)((i / per_row) * k + j);

                sum += (int64_t)m->rowreg[slot] * (int64_t)(int32_t)src[j].words[e];
                defined = (uint8_t)(defined && m->rowreg_defined[slot] && src[j].defined[e]);
            }
            result.words[e] = mul_mod(reduce_signed(sum, q), r_inv, q);
            result.defined[e] = defined;
        }

        if (bconv) {
            limb_scatter(m, (uint32_t)(x->dst0 + i * limb_buffers(m, x->logn)), x->logn, &result);
        } else {
            size_t w = word_index(m, buffer_row(m, x->dst0) + i, 0);

            memcpy(m->spm + w, result.words, n * sizeof *result.words);
            memcpy(m->spm_defined + w, result.defined, n);
        }
    }

    for (j = 0; j < k; j++)
        limb_free(&src[j]);
    free(src);
    limb_free(&result);
}

/* automorphism */

static void automorphism(dbf_model *m, const instr_t *x)
{
    size_t n = (size_t)1 << x->logn;
    uint64_t k = x->imm;
    uint32_t q = m->mods[x->mod].q;
    limb_t in = limb_alloc(n);
    limb_t out = limb_alloc(n);
    size_t i;

    limb_gather(m, x->src0, x->logn, &in);
    for (i = 0; i < n; i++) {
        if (x->form) {
            size_t from = (size_t)(((uint64_t)i * k + (k - 1) / 2) % n);

            out.words[i] = in.words[from];
            out.defined[i] = in.defined[from];
        } else {
            uint64_t image = (uint64_t)i * k;
            size_t to = (size_t)(image % n);
            uint32_t v = in.words[i] % q;

            out.words[to] = (image / n) & 1 ? sub_mod(0, v, q) : v;
            out.defined[to] = in.defined[i];
        }
    }
    limb_scatter(m, x->dst0, x->logn, &out);
    limb_free(&in);
    limb_free(&out);
}

/* memory unit */

static int mem_transfer(dbf_model *m, const instr_t *x)
{
    int load = x->opcode == OP_LOAD || x->opcode == OP_LOAD2D;
    int two_d = x->opcode == OP_LOAD2D || x->opcode == OP_STORE2D;
    uint64_t rows = two_d ? (x->imm & 0xffff) : limb_rows(m, x->logn);
    uint64_t first = buffer_row(m, load ? x->dst0 : x->src0);
    uint64_t segment_rows = two_d ? 1 : rows;
    uint64_t segment_bytes = segment_rows * (uint64_t)m->lanes * 4;
    uint64_t segments = rows / segment_rows;
    uint64_t span = two_d ? (rows - 1) * x->aux + segment_bytes : segment_bytes;
    uint8_t *data;
    uint8_t *defined;
    int resp = DBF_RESP_OKAY;
    int status;
    uint64_t s;

    if (load && m->hold_failed_stores) {
        status = failed_store_status(m, x->addr, span);
        if (status != DBF_ST_OK) {
            rows_undefine(m, first, rows);
            rows_poison(m, first, rows, 1);
            return status;
        }
    }
    data = malloc((size_t)segment_bytes);
    defined = malloc((size_t)segment_bytes);
    for (s = 0; s < segments; s++) {
        uint64_t addr = x->addr + s * (uint64_t)x->aux;
        uint64_t row = first + s * segment_rows;

        resp = worse_resp(resp, transfer_resp(m, addr, segment_bytes, !load));
        if (load) {
            mem_fetch(m, addr, data, defined, (size_t)segment_bytes);
            bytes_to_rows(m, row, segment_rows, data, defined);
        } else {
            rows_to_bytes(m, row, segment_rows, data, defined);
            transfer_write(m, addr, data, defined, segment_bytes);
        }
    }
    free(data);
    free(defined);

    if (load && resp != DBF_RESP_OKAY) {
        rows_undefine(m, first, rows);
        rows_poison(m, first, rows, 1);
    }
    if (!load && resp != DBF_RESP_OKAY && m->hold_failed_stores)
        failed_store_add(m, x->addr, span, resp_status(resp));
    return resp_status(resp);
}

static int valuation(uint32_t v)
{
    int count = 0;

    while (v && !(v & 1)) {
        count++;
        v >>= 1;
    }
    return count;
}

static int mod_load(dbf_model *m, const instr_t *x)
{
    uint8_t record[64];
    uint32_t word[16];
    int resp = transfer_resp(m, x->addr, 64, 0);
    int held = failed_store_status(m, x->addr, 64);
    int i;

    if (held != DBF_ST_OK)
        return held;
    if (resp != DBF_RESP_OKAY)
        return resp_status(resp);
    mem_fetch(m, x->addr, record, NULL, sizeof record);
    for (i = 0; i < 16; i++)
        word[i] = (uint32_t)record[4 * i] | (uint32_t)record[4 * i + 1] << 8 |
                  (uint32_t)record[4 * i + 2] << 16 | (uint32_t)record[4 * i + 3] << 24;

    if (!(word[0] & 1) || word[0] <= (1u << 16) || word[0] >= (1u << 31) || word[1] >= word[0] ||
        word[2] >= word[0])
        return DBF_ST_ILLEGAL_FIELD;
    for (i = 3; i < 16; i++)
        if (word[i])
            return DBF_ST_ILLEGAL_FIELD;

    m->mods[x->mod].loaded = 1;
    m->mods[x->mod].q = word[0];
    m->mods[x->mod].root = word[1];
    m->mods[x->mod].root_inv = word[2];
    m->mods[x->mod].valuation = valuation(word[0] - 1);
    return DBF_ST_OK;
}

/* exchange */

static xch_fault *xch_fault_take(dbf_model *m, uint32_t peer, uint32_t tag)
{
    xch_fault **link = &m->xch_faults;

    while (*link) {
        if ((*link)->peer == peer && (*link)->tag == tag) {
            xch_fault *f = *link;

            *link = f->next;
            return f;
        }
        link = &(*link)->next;
    }
    return NULL;
}

static void xch_append(xch_limb **list, uint32_t peer, uint32_t tag, const uint32_t *words,
                       const uint8_t *defined, size_t count)
{
    xch_limb *l = calloc(1, sizeof *l);

    l->peer = peer;
    l->tag = tag;
    l->count = count;
    l->words = malloc((count ? count : 1) * sizeof *l->words);
    l->defined = malloc(count ? count : 1);
    memcpy(l->words, words, count * sizeof *words);
    if (defined)
        memcpy(l->defined, defined, count);
    else
        memset(l->defined, 1, count);
    while (*list)
        list = &(*list)->next;
    *list = l;
}

static int exchange(dbf_model *m, const instr_t *x)
{
    uint32_t peer = x->aux & 3;
    uint32_t tag = x->imm & 0xffff;
    uint64_t rows = limb_rows(m, x->logn);
    size_t n = (size_t)rows * m->lanes;
    uint64_t first = buffer_row(m, x->opcode == OP_SEND ? x->src0 : x->dst0);
    xch_fault *f = xch_fault_take(m, peer, tag);
    int status = DBF_ST_OK;

    if (f) {
        status = f->status;
        free(f);
    }

    if (x->opcode == OP_SEND) {
        if (status == DBF_ST_OK) {
            const uint32_t *words = m->spm + word_index(m, first, 0);
            const uint8_t *defined = m->spm_defined + word_index(m, first, 0);

            xch_append(&m->sent, peer, tag, words, defined, n);
            if (m->link && (uint32_t)m->link->cluster_id == peer)
                xch_append(&m->link->supply, (uint32_t)m->cluster_id, tag, words, defined, n);
        }
        return status;
    }

    if (status == DBF_ST_OK) {
        xch_limb **link = &m->supply;

        while (*link && !((*link)->peer == peer && (*link)->tag == tag))
            link = &(*link)->next;
        if (!*link) {
            status = DBF_ST_XCH_TIMEOUT;
        } else {
            xch_limb *l = *link;

            *link = l->next;
            if (l->count != n) {
                status = DBF_ST_XCH_PROTOCOL;
            } else {
                memcpy(m->spm + word_index(m, first, 0), l->words, n * sizeof *l->words);
                memcpy(m->spm_defined + word_index(m, first, 0), l->defined, n);
            }
            free(l->words);
            free(l->defined);
            free(l);
        }
    }
    if (status != DBF_ST_OK) {
        rows_undefine(m, first, rows);
        rows_poison(m, first, rows, 1);
    }
    return status;
}

void dbf_model_xch_supply(dbf_model *m, uint32_t peer, uint32_t tag, const uint32_t *words,
                          size_t count)
{
    xch_append(&m->supply, peer & 3, tag & 0xffff, words, NULL, count);
}

size_t dbf_model_xch_take(dbf_model *m, uint32_t *peer, uint32_t *tag, uint32_t *words,
                          size_t max_words)
{
    xch_limb *l = m->sent;
    size_t count;

    if (!l)
        return 0;
    m->sent = l->next;
    count = l->count < max_words ? l->count : max_words;
    *peer = l->peer;
    *tag = l->tag;
    memcpy(words, l->words, count * sizeof *words);
    free(l->words);
    free(l->defined);
    free(l);
    return count;
}

void dbf_model_xch_fail(dbf_model *m, uint32_t peer, uint32_t tag, int status)
{
    xch_fault *f = calloc(1, sizeof *f);
    xch_fault **link = &m->xch_faults;

    f->peer = peer & 3;
    f->tag = tag & 0xffff;
    f->status = status;
    while (*link)
        link = &(*link)->next;
    *link = f;
}

void dbf_model_xch_link(dbf_model *a, dbf_model *b)
{
    a->link = b;
    b->link = a;
}

/* execution of a whole instruction, or of one half of a pair */

static int run_alone(dbf_model *m, const instr_t *x)
{
    size_t n = (size_t)1 << x->logn;
    int status = DBF_ST_OK;

    switch (x->opcode) {
    case OP_FENCE:
        break;
    case OP_LOAD:
    case OP_STORE:
    case OP_LOAD2D:
    case OP_STORE2D:
        status = mem_transfer(m, x);
        break;
    case OP_MODLOAD:
        status = mod_load(m, x);
        break;
    case OP_ROWLOAD:
        row_load(m, x);
        break;
    case OP_BCONV:
    case OP_MATMUL:
        matrix_product(m, x);
        break;
    case OP_AUTO:
        automorphism(m, x);
        break;
    case OP_SEND:
    case OP_RECV:
        status = exchange(m, x);
        break;
    case OP_NTT:
    case OP_INTT: {
        limb_t in = limb_alloc(n);
        limb_t out = limb_alloc(n);

        limb_gather(m, x->src0, x->logn, &in);
        transform(m, x, &in, &out);
        limb_scatter(m, x->dst0, x->logn, &out);
        limb_free(&in);
        limb_free(&out);
        break;
    }
    case OP_KEYEXP: {
        limb_t out = limb_alloc(n);

        key_expand(m, x, &out);
        limb_scatter(m, x->dst0, x->logn, &out);
        limb_free(&out);
        break;
    }
    case OP_P2LIFT:
    case OP_P2RECOVER: {
        int count = scratch_count(beta_of(x), x->logn);
        limb_t limbs[MAX_SCRATCH];
        limb_t single = limb_alloc(n);
        uint64_t span = limb_buffers(m, x->logn);
        int k;

        if (beta_of(x) == 0) {
            limb_free(&single);
            break;
        }
        for (k = 0; k < count; k++)
            limbs[k] = limb_alloc(n);
        if (x->opcode == OP_P2LIFT) {
            limb_gather(m, x->src0, x->logn, &single);
            p2_lift(m, x, &single, limbs, count);
            for (k = 0; k < count; k++)
                limb_scatter(m, (uint32_t)(x->dst0 + k * span), x->logn, &limbs[k]);
        } else {
            for (k = 0; k < count; k++)
                limb_gather(m, (uint32_t)(x->src0 + k * span), x->logn, &limbs[k]);
            p2_recover(m, x, limbs, &single, count);
            limb_scatter(m, x->dst0, x->logn, &single);
        }
        for (k = 0; k < count; k++)
            limb_free(&limbs[k]);
        limb_free(&single);
        break;
    }
    default: {
        limb_t src[5];
        limb_t out[2];
        int k;

        for (k = 0; k < 5; k++)
            src[k] = limb_alloc(n);
        out[0] = limb_alloc(n);
        out[1] = limb_alloc(n);
        limb_gather(m, x->src0, x->logn, &src[0]);
        if (sources_read(x->opcode) & 2)
            limb_gather(m, x->src1, x->logn, &src[1]);
        else
            memset(src[1].defined, 1, n);
        if (sources_read(x->opcode) & 4)
            limb_gather(m, x->src2, x->logn, &src[2]);
        else
            memset(src[2].defined, 1, n);
        if (x->opcode == OP_KSIP && x->acc) {
            limb_gather(m, x->dst0, x->logn, &src[3]);
            limb_gather(m, x->dst1, x->logn, &src[4]);
        }
        status = elementwise(m, x, src, out);
        if (status == DBF_ST_OK) {
            limb_scatter(m, x->dst0, x->logn, &out[0]);
            if (x->opcode == OP_KSIP)
                limb_scatter(m, x->dst1, x->logn, &out[1]);
        }
        for (k = 0; k < 5; k++)
            limb_free(&src[k]);
        limb_free(&out[0]);
        limb_free(&out[1]);
        break;
    }
    }
    return status;
}

/* producer half: its result goes to the stream, never to a buffer */
static int run_producer(dbf_model *m, const instr_t *x, limb_t *stream)
{
    size_t n = (size_t)1 << x->logn;
    int status = DBF_ST_OK;
    limb_t src[5];
    limb_t out[2];
    int k;

    switch (x->opcode) {
    case OP_NTT:
    case OP_INTT:
        src[0] = limb_alloc(n);
        limb_gather(m, x->src0, x->logn, &src[0]);
        transform(m, x, &src[0], stream);
        limb_free(&src[0]);
        break;
    case OP_KEYEXP:
        key_expand(m, x, stream);
        break;
    case OP_P2LIFT:
        src[0] = limb_alloc(n);
        limb_gather(m, x->src0, x->logn, &src[0]);
        p2_lift(m, x, &src[0], stream, 1);
        limb_free(&src[0]);
        break;
    default:
        for (k = 0; k < 5; k++)
            src[k] = limb_alloc(n);
        out[0] = *stream;
        out[1] = limb_alloc(n);
        limb_gather(m, x->src0, x->logn, &src[0]);
        if (sources_read(x->opcode) & 2)
            limb_gather(m, x->src1, x->logn, &src[1]);
        else
            memset(src[1].defined, 1, n);
        if (sources_read(x->opcode) & 4)
            limb_gather(m, x->src2, x->logn, &src[2]);
        else
            memset(src[2].defined, 1, n);
        status = elementwise(m, x, src, out);
        for (k = 0; k < 5; k++)
            limb_free(&src[k]);
        limb_free(&out[1]);
        break;
    }
    return status;
}

static int run_consumer(dbf_model *m, const instr_t *x, const limb_t *stream)
{
    size_t n = (size_t)1 << x->logn;
    int status = DBF_ST_OK;
    limb_t out[2];
    limb_t src[5];
    int k;

    out[0] = limb_alloc(n);
    out[1] = limb_alloc(n);

    switch (x->opcode) {
    case OP_NTT:
    case OP_INTT:
        transform(m, x, stream, &out[0]);
        limb_scatter(m, x->dst0, x->logn, &out[0]);
        break;
    case OP_P2RECOVER:
        p2_recover(m, x, stream, &out[0], 1);
        limb_scatter(m, x->dst0, x->logn, &out[0]);
        break;
    default: {
        uint32_t source[3];

        source[0] = x->src0;
        source[1] = x->src1;
        source[2] = x->src2;
        for (k = 0; k < 5; k++)
            src[k] = limb_alloc(n);
        for (k = 0; k < 3; k++) {
            if (k == x->csel) {
                memcpy(src[k].words, stream->words, n * sizeof *src[k].words);
                memcpy(src[k].defined, stream->defined, n);
            } else if ((sources_read(x->opcode) >> k) & 1) {
                limb_gather(m, source[k], x->logn, &src[k]);
            } else {
                memset(src[k].defined, 1, n);
            }
        }
        if (x->opcode == OP_KSIP && x->acc) {
            limb_gather(m, x->dst0, x->logn, &src[3]);
            limb_gather(m, x->dst1, x->logn, &src[4]);
        }
        status = elementwise(m, x, src, out);
        if (status == DBF_ST_OK) {
            limb_scatter(m, x->dst0, x->logn, &out[0]);
            if (x->opcode == OP_KSIP)
                limb_scatter(m, x->dst1, x->logn, &out[1]);
        }
        for (k = 0; k < 5; k++)
            limb_free(&src[k]);
        break;
    }
    }
    limb_free(&out[0]);
    limb_free(&out[1]);
    return status;
}

static int exec_single(dbf_model *m, const instr_t *x)
{
    int status = decode_one(m, x, ROLE_ALONE);

    if (status == DBF_ST_OK && !unit_present(m, x))
        status = DBF_ST_UNIT_ABSENT;
    if (status != DBF_ST_OK)
        return status;
    if (reads_poisoned(m, x, ROLE_ALONE))
        return DBF_ST_POISONED;

    status = run_alone(m, x);
    if (status == DBF_ST_OK &&
        !((x->opcode == OP_P2LIFT || x->opcode == OP_P2RECOVER) && beta_of(x) == 0))
        writes_finish(m, x, ROLE_ALONE, 1);
    return status;
}

static void exec_pair(dbf_model *m, const instr_t *producer, const instr_t *consumer,
                      uint8_t status[2])
{
    size_t n;
    limb_t stream;
    int s;

    status[0] = DBF_ST_CHAIN_PARTNER;
    status[1] = DBF_ST_CHAIN_PARTNER;

    /* decode, each half in table order, then the pair; a half that fails keeps its own status */
    s = decode_one(m, producer, ROLE_PRODUCER);
    if (s != DBF_ST_OK)
        status[0] = (uint8_t)s;
    s = decode_one(m, consumer, ROLE_CONSUMER);
    if (s != DBF_ST_OK)
        status[1] = (uint8_t)s;
    if (status[0] != DBF_ST_CHAIN_PARTNER || status[1] != DBF_ST_CHAIN_PARTNER)
        return;
    if (!check_pair(producer, consumer)) {
        status[0] = DBF_ST_CHAIN;
        return;
    }
    if (!unit_present(m, producer)) {
        status[0] = DBF_ST_UNIT_ABSENT;
        return;
    }
    if (!unit_present(m, consumer)) {
        status[1] = DBF_ST_UNIT_ABSENT;
        return;
    }

    /* issue */
    if (reads_poisoned(m, producer, ROLE_PRODUCER))
        status[0] = DBF_ST_POISONED;
    if (reads_poisoned(m, consumer, ROLE_CONSUMER))
        status[1] = DBF_ST_POISONED;
    if (status[0] == DBF_ST_POISONED || status[1] == DBF_ST_POISONED)
        return;

    n = (size_t)1 << producer->logn;
    stream = limb_alloc(n);
    s = run_producer(m, producer, &stream);
    if (s != DBF_ST_OK) {
        status[0] = (uint8_t)s;
        writes_finish(m, consumer, ROLE_CONSUMER, 0);
        limb_free(&stream);
        return;
    }
    s = run_consumer(m, consumer, &stream);
    limb_free(&stream);
    if (s != DBF_ST_OK) {
        status[1] = (uint8_t)s;
        writes_finish(m, consumer, ROLE_CONSUMER, 0);
        return;
    }
    writes_finish(m, consumer, ROLE_CONSUMER, 1);
    status[0] = DBF_ST_OK;
    status[1] = DBF_ST_OK;
}

int dbf_model_exec(dbf_model *m, const uint32_t instr[8], int ring, uint8_t status[2])
{
    instr_t x;
    int r = ring & (NUM_RINGS - 1);

    decode_fields(&x, instr);
    status[0] = DBF_ST_OK;
    status[1] = DBF_ST_OK;

    if (m->pending_valid[r]) {
        instr_t producer;

        decode_fields(&producer, m->pending[r]);
        m->pending_valid[r] = 0;
        exec_pair(m, &producer, &x, status);
        return 2;
    }
    if (x.chain) {
        memcpy(m->pending[r], instr, sizeof m->pending[r]);
        m->pending_valid[r] = 1;
        return 0;
    }
    status[0] = (uint8_t)exec_single(m, &x);
    return 1;
}
