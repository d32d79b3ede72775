`include "dbf_defs.vh"

// The harness is read first in one compilation unit with the engines, so they see these
// smaller ID pools. Two IDs a channel are the fewest at which bursts compete for them.
`ifndef DBF_OWN_IDS
`define DBF_OWN_IDS 2
`endif
`undef DBF_AXI_MAX_READS
`define DBF_AXI_MAX_READS `DBF_OWN_IDS
`undef DBF_AXI_MAX_WRITES
`define DBF_AXI_MAX_WRITES `DBF_OWN_IDS
