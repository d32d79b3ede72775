module dbf_wide_skid #(
    parameter WIDTH   = 512,
    parameter GROUP_W = 32,
    parameter GROUPS  = (WIDTH + GROUP_W - 1) / GROUP_W
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg  m_valid_reg;
  reg  m_valid_next;
  reg  skid_valid_reg;
  reg  skid_valid_next;
  reg  s_ready_reg;

  wire push = s_valid && s_ready_reg;
  wire output_free = !m_valid_reg || m_ready;

  always @(*) begin
    m_valid_next = m_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (output_free) begin
      m_valid_next = skid_valid_reg || push;
      skid_valid_next = 1'b0;
    end
    if (push && !output_free) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg <= 1'b0;
    end else begin
      m_valid_reg <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg <= !skid_valid_next;
    end
  end

  // One copy of both flags serves each data group. Synthesis folds the load
  // enables into the logic of every bit, so a copy reaches each bit twice and
  // drives about 2 GROUP_W loads.
  wire [2*GROUPS-1:0] valid_copy;

  dbf_copy_reg #(
      .WIDTH (2),
      .COPIES(GROUPS)
  ) u_valid_copies (
      .clk(clk),
      .rst(rst),
      .d  ({m_valid_next, skid_valid_next}),
      .q  (valid_copy)
  );

  // The groups load on s_valid alone, and the flags alone say which word is
  // valid. This keeps the handshake and s_ready_reg off the wide enables.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam LOW = group * GROUP_W;
      localparam SIZE = (LOW + GROUP_W > WIDTH) ? WIDTH - LOW : GROUP_W;

      wire output_full = valid_copy[2*group+1];
      wire skid_full = valid_copy[2*group];

      wire load_output = (!output_full || m_ready) && (skid_full || s_valid);
      wire load_skid = !skid_full && s_valid;

      reg [SIZE-1:0] output_data_reg;
      reg [SIZE-1:0] skid_data_reg;

      always @(posedge clk) begin
        if (load_output) begin
          output_data_reg <= skid_full ? skid_data_reg : s_data[LOW+:SIZE];
        end
        if (load_skid) begin
          skid_data_reg <= s_data[LOW+:SIZE];
        end
      end

      assign m_data[LOW+:SIZE] = output_data_reg;
    end
  endgenerate

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;

endmodule
