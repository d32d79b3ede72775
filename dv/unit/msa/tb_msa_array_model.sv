// behavioral stand-in for the array core, used until the core is merged
module dbf_msa_array #(
    parameter int ROWS = 16,
    parameter int COLS = 128,
    parameter int TAG_W = 16,
    parameter int GROUP_ROWS = ROWS / 2,
    parameter int ROW_IDX_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1,
    parameter int LATENCY0 = ROWS + COLS + 20,
    parameter int LATENCY1 = ROWS + COLS + 20 + GROUP_ROWS
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     s_step_valid,
    input  logic                     s_step_first,
    input  logic                     s_step_last,
    input  logic                     s_step_split,
    input  logic [      ROWS*32-1:0] s_step_weight,
    input  logic [    2*COLS*32-1:0] s_step_data,
    input  logic [        TAG_W-1:0] s_step_tag,
    input  logic [      ROWS*32-1:0] s_step_mod_q,
    input  logic [      ROWS*32-1:0] s_step_mod_q_inv_neg,
    output logic [              1:0] m_out_valid,
    output logic [  2*ROW_IDX_W-1:0] m_out_row,
    output logic [    2*COLS*32-1:0] m_out_data,
    output logic [      2*TAG_W-1:0] m_out_tag,
    output logic                     busy
);

  typedef logic signed [71:0] sum_t;

  sum_t acc[ROWS][COLS];
  longint cycle;

  typedef struct {
    longint due;
    int group;
    int row;
    logic [COLS*32-1:0] data;
    logic [TAG_W-1:0] tag;
  } out_row_t;

  out_row_t pending[$];

  function automatic logic [31:0] reduce(sum_t sum, logic [31:0] q);
    logic [95:0] value;
    sum_t reduced = sum % sum_t'(q);
    if (reduced < 0) reduced += sum_t'(q);
    value = 96'(reduced);
    repeat (64) value = value[0] ? (value + 96'(q)) >> 1 : value >> 1;
    return value[31:0];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      pending.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (s_step_valid) begin
        for (int r = 0; r < ROWS; r++) begin
          automatic int g = r / GROUP_ROWS;
          for (int c = 0; c < COLS; c++) begin
            automatic logic signed [31:0] w = s_step_weight[32*r+:32];
            automatic logic signed [31:0] x = (s_step_split && g == 1) ? s_step_data[32*(COLS+c)+:32]
                : s_step_data[32*c+:32];
            automatic sum_t product = sum_t'(w) * sum_t'(x);
            acc[r][c] = s_step_first ? product : acc[r][c] + product;
          end
        end
        if (s_step_last) begin
          for (int g = 0; g < 2; g++) begin
            for (int k = 0; k < GROUP_ROWS; k++) begin
              out_row_t row;
              automatic int r = g * GROUP_ROWS + k;
              row.due = cycle + (g == 0 ? LATENCY0 : LATENCY1) + k;
              row.group = g;
              row.row = k;
              row.tag = s_step_tag;
              for (int c = 0; c < COLS; c++)
              row.data[32*c+:32] = reduce(acc[r][c], s_step_mod_q[32*r+:32]);
              pending.push_back(row);
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    m_out_valid <= 2'b00;
    if (!rst) begin
      for (int n = 0; n < pending.size(); n++) begin
        if (pending[n].due == cycle) begin
          automatic int g = pending[n].group;
          m_out_valid[g] <= 1'b1;
          m_out_row[g*ROW_IDX_W+:ROW_IDX_W] <= ROW_IDX_W'(pending[n].row);
          m_out_data[g*COLS*32+:COLS*32] <= pending[n].data;
          m_out_tag[g*TAG_W+:TAG_W] <= pending[n].tag;
        end
      end
      for (int n = pending.size() - 1; n >= 0; n--) if (pending[n].due <= cycle) pending.delete(n);
    end
  end

  assign busy = (pending.size() != 0);

endmodule
