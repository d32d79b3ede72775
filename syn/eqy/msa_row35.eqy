[options]
splitnets on

[gold]
read_verilog -Irtl/include gold/dbf_ram_1r1w.v gold/dbf_msa_delay.v gold/dbf_msa_skew.v
read_verilog <<EOT
module msa_skew_both (
    input  wire         clk,
    input  wire         rst,
    input  wire         skew_early,
    input  wire [  2:0] skew_line,
    input  wire [  2:0] deskew_line,
    input  wire [127:0] skew_in,
    input  wire [127:0] deskew_in,
    output wire [127:0] skew_out,
    output wire [127:0] deskew_out
);
  dbf_msa_skew #(.COLS(4), .BASE(0), .DESKEW(0)) u_skew (
      .clk(clk), .rst(rst), .early_valid(skew_early), .valid_line(skew_line), .in_data(skew_in), .out_data(skew_out)
  );
  dbf_msa_skew #(.COLS(4), .BASE(0), .DESKEW(1)) u_deskew (
      .clk(clk), .rst(rst), .early_valid(1'b0), .valid_line(deskew_line), .in_data(deskew_in), .out_data(deskew_out)
  );
endmodule
EOT
prep -flatten -top msa_skew_both
opt_clean -purge

[gate]
read_verilog -Irtl/include gold/dbf_ram_1r1w.v gold/dbf_msa_delay.v gate/dbf_msa_skew.v
read_verilog <<EOT
module msa_skew_both (
    input  wire         clk,
    input  wire         rst,
    input  wire         skew_early,
    input  wire [  2:0] skew_line,
    input  wire [  2:0] deskew_line,
    input  wire [127:0] skew_in,
    input  wire [127:0] deskew_in,
    output wire [127:0] skew_out,
    output wire [127:0] deskew_out
);
  dbf_msa_skew #(.COLS(4), .BASE(0), .DESKEW(0)) u_skew (
      .clk(clk), .rst(rst), .early_valid(skew_early), .valid_line(skew_line), .in_data(skew_in), .out_data(skew_out)
  );
  dbf_msa_skew #(.COLS(4), .BASE(0), .DESKEW(1)) u_deskew (
      .clk(clk), .rst(rst), .early_valid(1'b0), .valid_line(deskew_line), .in_data(deskew_in), .out_data(deskew_out)
  );
endmodule
EOT
prep -flatten -top msa_skew_both
opt_clean -purge

[strategy sat]
use sat
depth 10
