module dbf_cp_queue #(
    parameter DEPTH = 64,
    parameter SLOT_W = 6,
    parameter PARTNER_W = 10
) (
    input wire clk,
    input wire rst,

    input wire                 push,
    input wire [   SLOT_W-1:0] push_slot,
    input wire [PARTNER_W-1:0] push_partner,

    output wire [   SLOT_W-1:0] next_slot,
    input  wire [PARTNER_W-1:0] next_partner,

    output wire                 head_valid,
    output wire [   SLOT_W-1:0] head_slot,
    output wire [PARTNER_W-1:0] head_partner,
    input  wire                 pop
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_ENTRY = DEPTH - 1;

  reg [SLOT_W-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg head_valid_reg;
  reg [SLOT_W-1:0] head_slot_reg;
  reg [PARTNER_W-1:0] head_partner_reg;

  // head update
  wire stored = (count_reg != {COUNT_W{1'b0}});
  wire keep = head_valid_reg && !pop;
  wire advance = stored && !keep;
  wire bypass = push && !stored && !keep;
  wire store = push && !bypass;

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      head_valid_reg <= keep || stored || push;
      if (store) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (advance) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (store && !advance) begin
        count_reg <= count_reg + 1'b1;
      end else if (advance && !store) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Every push writes the storage, even one that goes straight to the head,
  // so that the write enables do not wait for the pop. Such a word is never
  // read, because the storage is empty and the write pointer stays.
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= push_slot;
    end
  end

  // The partner fields of a slot that moves up from storage are looked up in
  // the window's slot state (next_partner), which it entered at least a cycle
  // earlier. Only a slot that goes straight to the head takes them with the
  // push.
  always @(posedge clk) begin
    if (!keep) begin
      head_slot_reg <= stored ? mem[rd_ptr_reg] : push_slot;
      head_partner_reg <= stored ? next_partner : push_partner;
    end
  end

  assign next_slot = mem[rd_ptr_reg];
  assign head_valid = head_valid_reg;
  assign head_slot = head_slot_reg;
  assign head_partner = head_partner_reg;

endmodule
