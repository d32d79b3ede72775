import ctypes

import numpy as np

FULL = (256, 32768, 16, 128, 8192, 64)
REDUCED = (16, 256, 4, 16, 512, 64)

OP = {
    "FENCE": 0x01, "LOAD": 0x02, "STORE": 0x03, "LOAD2D": 0x04, "STORE2D": 0x05,
    "MODLOAD": 0x08, "NTT": 0x10, "INTT": 0x11, "ADD": 0x20, "SUB": 0x21, "MUL": 0x22,
    "MAC": 0x23, "SMUL": 0x24, "RESCALE": 0x25, "KSIP": 0x26, "ROWLOAD": 0x30,
    "BCONV": 0x31, "MATMUL": 0x32, "AUTO": 0x40, "KEYEXP": 0x50, "P2LIFT": 0x60,
    "P2RECOVER": 0x61, "SEND": 0x70, "RECV": 0x71,
}

ST = {
    "OK": 0x00, "CANCELLED": 0x01, "ILLEGAL_OPCODE": 0x02, "ILLEGAL_FIELD": 0x03,
    "BUFFER_RANGE": 0x04, "LOGN_RANGE": 0x05, "MOD_NOT_LOADED": 0x06, "MOD_ROOT": 0x07,
    "K_RANGE": 0x08, "OVERFLOW_BOUND": 0x09, "BETA_RANGE": 0x0a, "OVERLAP": 0x0b,
    "POISONED": 0x0c, "AXI_SLVERR": 0x0d, "AXI_DECERR": 0x0e, "XCH_TIMEOUT": 0x0f,
    "XCH_PROTOCOL": 0x10, "CHAIN": 0x11, "CHAIN_PARTNER": 0x12, "UNIT_ABSENT": 0x13,
}

FIELDS = {
    "chain": 8, "acc": 9, "form": 10, "split": 11, "csel": 12, "tag": 16, "logn": 32,
    "mod": 40, "dst0": 48, "dst1": 64, "src0": 80, "src1": 96, "src2": 112, "addr": 128,
    "imm": 192, "aux": 224,
}

MOD_RECORDS = 0x40000000


def encode(opcode, raw=0, **fields):
    value = OP[opcode] if isinstance(opcode, str) else opcode
    for name, v in fields.items():
        value |= v << FIELDS[name]
    value |= raw
    return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(8)]


def load_library(path):
    lib = ctypes.CDLL(path)
    handle = ctypes.c_void_p
    u8p = ctypes.POINTER(ctypes.c_uint8)
    u32p = ctypes.POINTER(ctypes.c_uint32)
    lib.dbf_model_new.restype = handle
    lib.dbf_model_new.argtypes = [ctypes.c_int] * 6
    lib.dbf_model_free.argtypes = [handle]
    lib.dbf_model_set_cluster_id.argtypes = [handle, ctypes.c_int]
    lib.dbf_model_set_units.argtypes = [handle, ctypes.c_uint32]
    lib.dbf_model_mem_write.argtypes = [handle, ctypes.c_uint64, u8p, ctypes.c_size_t]
    lib.dbf_model_mem_read.argtypes = [handle, ctypes.c_uint64, u8p, ctypes.c_size_t]
    lib.dbf_model_mem_defined.argtypes = [handle, ctypes.c_uint64, ctypes.c_size_t]
    lib.dbf_model_mem_error.argtypes = [handle, ctypes.c_uint64, ctypes.c_uint64, ctypes.c_int]
    lib.dbf_model_mem_error_clear.argtypes = [handle]
    lib.dbf_model_mem_hold_failed_stores.argtypes = [handle, ctypes.c_int]
    lib.dbf_model_spm_read.restype = ctypes.c_uint32
    lib.dbf_model_spm_read.argtypes = [handle, ctypes.c_uint32, ctypes.c_uint32]
    lib.dbf_model_spm_write.argtypes = [handle, ctypes.c_uint32, ctypes.c_uint32, ctypes.c_uint32]
    lib.dbf_model_spm_defined.argtypes = [handle, ctypes.c_uint32]
    lib.dbf_model_spm_word_defined.argtypes = [handle, ctypes.c_uint32, ctypes.c_uint32]
    lib.dbf_model_rowreg_read.restype = ctypes.c_uint32
    lib.dbf_model_rowreg_read.argtypes = [handle, ctypes.c_uint32, ctypes.c_uint32]
    lib.dbf_model_mod_loaded.argtypes = [handle, ctypes.c_uint32]
    lib.dbf_model_mod_q.restype = ctypes.c_uint32
    lib.dbf_model_mod_q.argtypes = [handle, ctypes.c_uint32]
    lib.dbf_model_exec.argtypes = [handle, u32p, ctypes.c_int, u8p]
    lib.dbf_model_reset.argtypes = [handle, ctypes.c_int]
    lib.dbf_model_poisoned.argtypes = [handle, ctypes.c_uint32]
    lib.dbf_model_xch_supply.argtypes = [handle, ctypes.c_uint32, ctypes.c_uint32, u32p,
                                         ctypes.c_size_t]
    lib.dbf_model_xch_take.restype = ctypes.c_size_t
    lib.dbf_model_xch_take.argtypes = [handle, u32p, u32p, u32p, ctypes.c_size_t]
    lib.dbf_model_xch_fail.argtypes = [handle, ctypes.c_uint32, ctypes.c_uint32, ctypes.c_int]
    lib.dbf_model_xch_link.argtypes = [handle, handle]
    lib.dbf_model_shake128.argtypes = [u8p, ctypes.c_size_t, u8p, ctypes.c_size_t]
    return lib


def as_u8(buffer):
    return ctypes.cast(buffer, ctypes.POINTER(ctypes.c_uint8))


class Model:
    def __init__(self, lib, build):
        self.lib = lib
        self.lanes, self.depth, self.array_rows, self.array_cols, self.rowreg_depth, \
            self.num_moduli = build
        self.handle = lib.dbf_model_new(*build)
        if not self.handle:
            raise RuntimeError("model construction failed")
        self.log_lanes = self.lanes.bit_length() - 1
        self.logn_max = 2 * self.log_lanes
        self.logn_min = self.logn_max - 3
        self.rows_per_buffer = self.lanes // 8
        self.num_buffers = 8 * self.depth // self.lanes

    def close(self):
        if self.handle:
            self.lib.dbf_model_free(self.handle)
            self.handle = None

    def exec(self, words, ring=0):
        instr = (ctypes.c_uint32 * 8)(*words)
        status = (ctypes.c_uint8 * 2)()
        count = self.lib.dbf_model_exec(self.handle, instr, ring, status)
        return [status[i] for i in range(count)]

    def run(self, opcode, **fields):
        return self.exec(encode(opcode, **fields))

    def mem_write(self, addr, data):
        data = bytes(data)
        buffer = ctypes.create_string_buffer(data, len(data))
        self.lib.dbf_model_mem_write(self.handle, addr, as_u8(buffer), len(data))

    def mem_read(self, addr, length):
        buffer = ctypes.create_string_buffer(length)
        self.lib.dbf_model_mem_read(self.handle, addr, as_u8(buffer), length)
        return buffer.raw

    def words_write(self, addr, words):
        self.mem_write(addr, np.asarray(words, dtype="<u4").tobytes())

    def words_read(self, addr, count):
        return np.frombuffer(self.mem_read(addr, 4 * count), dtype="<u4").astype(np.int64)

    def spm_read(self, row, lane):
        return self.lib.dbf_model_spm_read(self.handle, row, lane)

    def spm_write(self, row, lane, word):
        self.lib.dbf_model_spm_write(self.handle, row, lane, word)

    def spm_defined(self, row):
        return self.lib.dbf_model_spm_defined(self.handle, row)

    def poisoned(self, buffer):
        return self.lib.dbf_model_poisoned(self.handle, buffer)

    def rows(self, logn):
        return (1 << logn) // self.lanes

    def buffers(self, logn):
        return max(1, 1 << (logn - self.logn_min))

    def image(self, limb, logn):
        """memory image of a limb given in index order"""
        rows = self.rows(logn)
        return np.asarray(limb, dtype=np.int64).reshape(self.lanes, rows).T.flatten()

    def limb_from_image(self, image, logn):
        rows = self.rows(logn)
        return np.asarray(image, dtype=np.int64).reshape(rows, self.lanes).T.flatten()

    def put_limb(self, buffer, limb, logn, addr=0x10000000):
        self.words_write(addr, self.image(limb, logn))
        status = self.run("LOAD", logn=logn, dst0=buffer, addr=addr)
        if status != [ST["OK"]]:
            raise RuntimeError("LOAD failed with status %s" % status)

    def get_limb(self, buffer, logn, addr=0x20000000):
        status = self.run("STORE", logn=logn, src0=buffer, addr=addr)
        if status != [ST["OK"]]:
            raise RuntimeError("STORE failed with status %s" % status)
        return self.limb_from_image(self.words_read(addr, 1 << logn), logn)

    def load_modulus(self, index, q, root, root_inv, extra=None):
        record = [q, root, root_inv] + [0] * 13
        if extra:
            for position, value in extra.items():
                record[position] = value
        addr = MOD_RECORDS + 64 * index
        self.words_write(addr, record)
        return self.run("MODLOAD", mod=index, addr=addr)
