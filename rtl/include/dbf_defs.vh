`ifndef DBF_DEFS_VH
`define DBF_DEFS_VH

// full-size parameter defaults
`define DBF_LANES_FULL 256
`define DBF_BANK_DEPTH_FULL 32768
`define DBF_ARRAY_ROWS_FULL 16
`define DBF_ARRAY_COLS_FULL 128
`define DBF_ROWREG_DEPTH_FULL 8192
`define DBF_NUM_MODULI_FULL 64
`define DBF_WINDOW_DEPTH_FULL 64

// reduced-size parameter defaults
`define DBF_LANES_REDUCED 16
`define DBF_BANK_DEPTH_REDUCED 256
`define DBF_ARRAY_ROWS_REDUCED 4
`define DBF_ARRAY_COLS_REDUCED 16
`define DBF_ROWREG_DEPTH_REDUCED 512

// words and moduli
`define DBF_WORD_W 32
`define DBF_ACC_W 72
`define DBF_MOD_INDEX_W 6
`define DBF_LOGN_W 5
`define DBF_BUF_W 16
`define DBF_ADDR_W 64
`define DBF_NUM_RINGS 4
`define DBF_RING_INDEX_W 16
`define DBF_SLOT_W 6
`define DBF_STATUS_W 8
`define DBF_TAG_W 16

// modular multiplier
`define DBF_MONT_LATENCY 8
`define DBF_BARRETT_LATENCY 10

// scratchpad
`define DBF_SPM_RD_LATENCY 6
`define DBF_SPM_CLIENTS 8
// words per ram wrapper of a bank, 32 register-file macros of 128 rows
`define DBF_SPM_TILE_GROUP_DEPTH 4096
`define DBF_SPM_MODE_W 1
`define DBF_SPM_MODE_ROW 1'b0
`define DBF_SPM_MODE_AFFINE 1'b1
`define DBF_SLEEP_IDLE_CYCLES 1024
`define DBF_WAKE_CYCLES 4

// scratchpad client ranks, highest priority first
`define DBF_CLIENT_NTT 3'd0
`define DBF_CLIENT_MSA 3'd1
`define DBF_CLIENT_EWU 3'd2
`define DBF_CLIENT_AUT 3'd3
`define DBF_CLIENT_P2U 3'd4
`define DBF_CLIENT_XCH 3'd5
`define DBF_CLIENT_KXU 3'd6
`define DBF_CLIENT_MEM 3'd7
`define DBF_SPM_AGE_LIMIT 64

// execution units
`define DBF_UNIT_W 4
`define DBF_NUM_UNITS 9
`define DBF_UNIT_CP 4'd0
`define DBF_UNIT_MEM 4'd1
`define DBF_UNIT_NTT 4'd2
`define DBF_UNIT_EWU 4'd3
`define DBF_UNIT_MSA 4'd4
`define DBF_UNIT_AUT 4'd5
`define DBF_UNIT_KXU 4'd6
`define DBF_UNIT_P2U 4'd7
`define DBF_UNIT_XCH 4'd8

// reset copies that the always-on slice drives into the compute domain
`define DBF_COMPUTE_RESETS 12
`define DBF_RETAINED_RESETS 3

// instruction fields
`define DBF_INSTR_W 256
`define DBF_INSTR_BYTES 32
`define DBF_F_OPCODE 7:0
`define DBF_F_CHAIN 8
`define DBF_F_ACC 9
`define DBF_F_FORM 10
`define DBF_F_SPLIT 11
`define DBF_F_CSEL 13:12
`define DBF_F_RSVD0 15:14
`define DBF_F_TAG 31:16
`define DBF_F_LOGN 36:32
`define DBF_F_RSVD1 39:37
`define DBF_F_MOD 45:40
`define DBF_F_RSVD2 47:46
`define DBF_F_DST0 63:48
`define DBF_F_DST1 79:64
`define DBF_F_SRC0 95:80
`define DBF_F_SRC1 111:96
`define DBF_F_SRC2 127:112
`define DBF_F_ADDR 191:128
`define DBF_F_IMM 223:192
`define DBF_F_AUX 255:224

// opcodes
`define DBF_OP_W 8
`define DBF_OP_FENCE 8'h01
`define DBF_OP_LOAD 8'h02
`define DBF_OP_STORE 8'h03
`define DBF_OP_LOAD2D 8'h04
`define DBF_OP_STORE2D 8'h05
`define DBF_OP_MODLOAD 8'h08
`define DBF_OP_NTT 8'h10
`define DBF_OP_INTT 8'h11
`define DBF_OP_ADD 8'h20
`define DBF_OP_SUB 8'h21
`define DBF_OP_MUL 8'h22
`define DBF_OP_MAC 8'h23
`define DBF_OP_SMUL 8'h24
`define DBF_OP_RESCALE 8'h25
`define DBF_OP_KSIP 8'h26
`define DBF_OP_ROWLOAD 8'h30
`define DBF_OP_BCONV 8'h31
`define DBF_OP_MATMUL 8'h32
`define DBF_OP_AUTO 8'h40
`define DBF_OP_KEYEXP 8'h50
`define DBF_OP_P2LIFT 8'h60
`define DBF_OP_P2RECOVER 8'h61
`define DBF_OP_SEND 8'h70
`define DBF_OP_RECV 8'h71

// chained operand select
`define DBF_CSEL_SRC0 2'd0
`define DBF_CSEL_SRC1 2'd1
`define DBF_CSEL_SRC2 2'd2

// completion status codes
`define DBF_ST_OK 8'h00
`define DBF_ST_CANCELLED 8'h01
`define DBF_ST_ILLEGAL_OPCODE 8'h02
`define DBF_ST_ILLEGAL_FIELD 8'h03
`define DBF_ST_BUFFER_RANGE 8'h04
`define DBF_ST_LOGN_RANGE 8'h05
`define DBF_ST_MOD_NOT_LOADED 8'h06
`define DBF_ST_MOD_ROOT 8'h07
`define DBF_ST_K_RANGE 8'h08
`define DBF_ST_OVERFLOW_BOUND 8'h09
`define DBF_ST_BETA_RANGE 8'h0a
`define DBF_ST_OVERLAP 8'h0b
`define DBF_ST_POISONED 8'h0c
`define DBF_ST_AXI_SLVERR 8'h0d
`define DBF_ST_AXI_DECERR 8'h0e
`define DBF_ST_XCH_TIMEOUT 8'h0f
`define DBF_ST_XCH_PROTOCOL 8'h10
`define DBF_ST_CHAIN 8'h11
`define DBF_ST_CHAIN_PARTNER 8'h12
`define DBF_ST_UNIT_ABSENT 8'h13
`define DBF_ST_FETCH_ERROR 8'h14

// completion record
`define DBF_CPL_W 128
`define DBF_CPL_BYTES 16
`define DBF_C_TAG 15:0
`define DBF_C_RING 17:16
`define DBF_C_RSVD0 23:18
`define DBF_C_STATUS 31:24
`define DBF_C_INDEX 47:32
`define DBF_C_OPCODE 55:48
`define DBF_C_RSVD1 62:56
`define DBF_C_PHASE 63
`define DBF_C_SEQ 95:64
`define DBF_C_RSVD2 127:96

// modulus record in memory
`define DBF_MREC_Q 31:0
`define DBF_MREC_ROOT 63:32
`define DBF_MREC_ROOT_INV 95:64

// memory bursts
`define DBF_AXI_DATA_W 512
`define DBF_AXI_STRB_W 64
`define DBF_AXI_ID_W 6
`define DBF_AXI_LEN_W 8
`define DBF_AXI_BURST_BEATS 16
`define DBF_AXI_MAX_READS 32
`define DBF_AXI_MAX_WRITES 16
`define DBF_FETCH_BURST_BEATS 8
`define DBF_LIMB_ALIGN_BYTES 1024

// exchange packets
`define DBF_XCH_DATA_W 512
`define DBF_XCH_ID_W 2
`define DBF_XCH_USER_W 32
`define DBF_XU_KIND 1:0
`define DBF_XU_XTAG 17:2
`define DBF_XU_RECV_NUM 25:18
`define DBF_XU_LOGN 30:26
`define DBF_XU_CUT 31
`define DBF_XCH_RECV_NUM_W 8
`define DBF_XK_DATA 2'd0
`define DBF_XK_CTS 2'd1

// register offsets
`define DBF_REG_ADDR_W 12
`define DBF_R_ID 12'h000
`define DBF_R_CONFIG 12'h004
`define DBF_R_CLUSTER 12'h008
`define DBF_R_CTRL 12'h010
`define DBF_R_STATUS 12'h014
`define DBF_R_IRQ_STATUS 12'h020
`define DBF_R_IRQ_ENABLE 12'h024
`define DBF_R_IRQ_COALESCE 12'h028
`define DBF_R_CPL_BASE_LO 12'h030
`define DBF_R_CPL_BASE_HI 12'h034
`define DBF_R_CPL_SIZE 12'h038
`define DBF_R_CPL_HEAD 12'h03c
`define DBF_R_CPL_TAIL 12'h040
`define DBF_R_ERR_STATUS 12'h044
`define DBF_R_ERR_ADDR_LO 12'h048
`define DBF_R_ERR_ADDR_HI 12'h04c
`define DBF_R_PM_CTRL 12'h080
`define DBF_R_PM_STATUS 12'h084
`define DBF_R_Q_TIMEOUT 12'h088
`define DBF_R_XCH_TIMEOUT 12'h08c
`define DBF_R_UNIT_ENABLED 12'h090
`define DBF_R_RING_BASE 12'h100
`define DBF_R_RING_STRIDE 12'h020
`define DBF_RR_BASE_LO 12'h000
`define DBF_RR_BASE_HI 12'h004
`define DBF_RR_SIZE 12'h008
`define DBF_RR_HEAD 12'h00c
`define DBF_RR_TAIL 12'h010
`define DBF_RR_CTRL 12'h014
`define DBF_RR_STATUS 12'h018
`define DBF_RR_RESUME 12'h01c

`define DBF_ID_VALUE 32'h44424631

`endif
