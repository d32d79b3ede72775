module dbf_cp_poison #(
    parameter NUM_BUFFERS = 1024,
    parameter RANGE_W = 11
) (
    input wire clk,
    input wire rst,
    input wire retained_rst,

    input wire                 update_valid,
    input wire                 update_set,
    input wire [4*RANGE_W-1:0] update_ranges,

    input  wire [20*RANGE_W-1:0] check_ranges,
    output wire [           9:0] check_hit
);

  reg [NUM_BUFFERS-1:0] poison_reg;

  function [NUM_BUFFERS-1:0] span;
    input [RANGE_W-1:0] first;
    input [RANGE_W-1:0] limit;
    span = ({NUM_BUFFERS{1'b1}} << first) & ~({NUM_BUFFERS{1'b1}} << limit);
  endfunction

  wire [NUM_BUFFERS-1:0] update_mask = span(
      update_ranges[0+:RANGE_W], update_ranges[RANGE_W+:RANGE_W]
  ) | span(
      update_ranges[2*RANGE_W+:RANGE_W], update_ranges[3*RANGE_W+:RANGE_W]
  );

  // updates are held off in reset, because the window that sends them is not
  // reset yet at the first edge after power returns
  always @(posedge clk) begin
    if (retained_rst) begin
      poison_reg <= {NUM_BUFFERS{1'b0}};
    end else if (update_valid && !rst) begin
      if (update_set) begin
        poison_reg <= poison_reg | update_mask;
      end else begin
        poison_reg <= poison_reg & ~update_mask;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 10; g = g + 1) begin : g_check
      assign check_hit[g] = ((poison_reg & span(
          check_ranges[2*g*RANGE_W+:RANGE_W], check_ranges[(2*g+1)*RANGE_W+:RANGE_W]
      )) != {NUM_BUFFERS{1'b0}});
    end
  endgenerate

endmodule
