`include "dbf_defs.vh"

module dbf_tb_spm_peek #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256
) ();

  import dbf_tb_pkg::*;

  // row r of a bank is word r mod TILE_GROUP_DEPTH of its tile group r / TILE_GROUP_DEPTH
  localparam int TILE_GROUP_DEPTH = (BANK_DEPTH < `DBF_SPM_TILE_GROUP_DEPTH) ? BANK_DEPTH :
      `DBF_SPM_TILE_GROUP_DEPTH;
  localparam int TILE_GROUPS = BANK_DEPTH / TILE_GROUP_DEPTH;

  int cluster;

  initial begin
    cluster = cluster_of_path($sformatf("%m"));
    peek_present[cluster] = 1;
  end

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    for (genvar t = 0; t < TILE_GROUPS; t++) begin : g_tile
      always @(peek_request[cluster]) begin
        for (int row = peek_row_first[cluster]; row < peek_row_first[cluster] + peek_row_count[cluster]; row++)
          if (row / TILE_GROUP_DEPTH == t)
            peek_words[cluster][row*LANES+b] = g_bank[b].u_bank.g_tile[t].u_ram.mem[row%TILE_GROUP_DEPTH];
      end
    end
  end

endmodule
