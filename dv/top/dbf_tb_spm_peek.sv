module dbf_tb_spm_peek #(
    parameter int LANES = 16
) ();

  import dbf_tb_pkg::*;

  int cluster;

  initial begin
    cluster = cluster_of_path($sformatf("%m"));
    peek_present[cluster] = 1;
  end

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    always @(peek_request) begin
      if (peek_cluster == cluster) begin
        for (int row = peek_row_first; row < peek_row_first + peek_row_count; row++)
          peek_words[row*LANES+b] = g_bank[b].u_bank.mem[row];
      end
    end
  end

endmodule
