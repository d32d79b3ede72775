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
    always @(peek_request[cluster]) begin
      for (int row = peek_row_first[cluster]; row < peek_row_first[cluster] + peek_row_count[cluster]; row++)
        peek_words[cluster][row*LANES+b] = g_bank[b].u_bank.mem[row];
    end
  end

endmodule
