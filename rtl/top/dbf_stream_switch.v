`include "dbf_defs.vh"

module dbf_stream_switch #(
    parameter LANES = `DBF_LANES_FULL,
    parameter ROUTE_DEPTH = 8
) (
    input wire clk,
    input wire rst,

    input  wire                      chain_route_valid,
    input  wire [   `DBF_UNIT_W-1:0] chain_route_producer,
    input  wire [   `DBF_UNIT_W-1:0] chain_route_consumer,
    output wire [`DBF_NUM_UNITS-1:0] chain_out_room,
    output wire [`DBF_NUM_UNITS-1:0] chain_in_room,

    input  wire [           3:0] s_chain_valid,
    output wire [           3:0] s_chain_ready,
    input  wire [4*32*LANES-1:0] s_chain_data,
    input  wire [           3:0] s_chain_last,

    output wire [           2:0] m_chain_valid,
    input  wire [           2:0] m_chain_ready,
    output wire [3*32*LANES-1:0] m_chain_data,
    output wire [           2:0] m_chain_last,

    output wire route_overflow
);

  localparam DATA_W = 32 * LANES;
  localparam PRODUCERS = 4;
  localparam CONSUMERS = 3;
  localparam PIDX_W = 2;
  localparam CIDX_W = 2;

  // producer and consumer numbering
  localparam [PIDX_W-1:0] PROD_NTT = 2'd0;
  localparam [PIDX_W-1:0] PROD_EWU = 2'd1;
  localparam [PIDX_W-1:0] PROD_KXU = 2'd2;
  localparam [PIDX_W-1:0] PROD_P2U = 2'd3;
  localparam [CIDX_W-1:0] CONS_EWU = 2'd0;
  localparam [CIDX_W-1:0] CONS_NTT = 2'd1;
  localparam [CIDX_W-1:0] CONS_P2U = 2'd2;

  reg [PIDX_W-1:0] route_producer;
  reg [CIDX_W-1:0] route_consumer;

  always @(*) begin
    case (chain_route_producer)
      `DBF_UNIT_EWU: route_producer = PROD_EWU;
      `DBF_UNIT_KXU: route_producer = PROD_KXU;
      `DBF_UNIT_P2U: route_producer = PROD_P2U;
      default:       route_producer = PROD_NTT;
    endcase
    case (chain_route_consumer)
      `DBF_UNIT_NTT: route_consumer = CONS_NTT;
      `DBF_UNIT_P2U: route_consumer = CONS_P2U;
      default:       route_consumer = CONS_EWU;
    endcase
  end

  // route queues
  wire [PRODUCERS-1:0] prod_route_valid;
  wire [PRODUCERS*CIDX_W-1:0] prod_route_head;
  wire [PRODUCERS-1:0] prod_route_pop;
  wire [PRODUCERS-1:0] prod_route_full;
  wire [CONSUMERS-1:0] cons_route_valid;
  wire [CONSUMERS*PIDX_W-1:0] cons_route_head;
  wire [CONSUMERS-1:0] cons_route_pop;
  wire [CONSUMERS-1:0] cons_route_full;

  genvar p;
  genvar c;
  generate
    for (p = 0; p < PRODUCERS; p = p + 1) begin : g_prod_route
      wire push_ready;

      dbf_fifo #(
          .WIDTH(CIDX_W),
          .DEPTH(ROUTE_DEPTH)
      ) u_route (
          .clk    (clk),
          .rst    (rst),
          .s_valid(chain_route_valid && route_producer == p),
          .s_ready(push_ready),
          .s_data (route_consumer),
          .m_valid(prod_route_valid[p]),
          .m_ready(prod_route_pop[p]),
          .m_data (prod_route_head[p*CIDX_W+:CIDX_W]),
          .count  ()
      );

      assign prod_route_full[p] = !push_ready;
    end

    for (c = 0; c < CONSUMERS; c = c + 1) begin : g_cons_route
      wire push_ready;

      dbf_fifo #(
          .WIDTH(PIDX_W),
          .DEPTH(ROUTE_DEPTH)
      ) u_route (
          .clk    (clk),
          .rst    (rst),
          .s_valid(chain_route_valid && route_consumer == c),
          .s_ready(push_ready),
          .s_data (route_producer),
          .m_valid(cons_route_valid[c]),
          .m_ready(cons_route_pop[c]),
          .m_data (cons_route_head[c*PIDX_W+:PIDX_W]),
          .count  ()
      );

      assign cons_route_full[c] = !push_ready;
    end
  endgenerate

  // a route is live when both queue heads name each other
  reg [PRODUCERS*CONSUMERS-1:0] live;
  integer lp;
  integer lc;
  always @(*) begin
    for (lp = 0; lp < PRODUCERS; lp = lp + 1) begin
      for (lc = 0; lc < CONSUMERS; lc = lc + 1) begin
        live[lp*CONSUMERS+lc] = prod_route_valid[lp] && cons_route_valid[lc]
            && prod_route_head[lp*CIDX_W+:CIDX_W] == lc[CIDX_W-1:0]
            && cons_route_head[lc*PIDX_W+:PIDX_W] == lp[PIDX_W-1:0];
      end
    end
  end

  // consumer side
  wire [CONSUMERS-1:0] skid_s_valid;
  wire [CONSUMERS-1:0] skid_s_ready;
  wire [CONSUMERS*(DATA_W+1)-1:0] skid_s_data;

  generate
    for (c = 0; c < CONSUMERS; c = c + 1) begin : g_cons
      wire [PIDX_W-1:0] source = cons_route_head[c*PIDX_W+:PIDX_W];
      wire              matched = live[source*CONSUMERS+c];

      assign skid_s_valid[c] = matched && s_chain_valid[source];
      assign skid_s_data[c*(DATA_W+1)+:DATA_W+1] = {
        s_chain_last[source], s_chain_data[source*DATA_W+:DATA_W]
      };
      assign cons_route_pop[c] = skid_s_valid[c] && skid_s_ready[c] && s_chain_last[source];

      dbf_skid #(
          .WIDTH(DATA_W + 1)
      ) u_out (
          .clk    (clk),
          .rst    (rst),
          .s_valid(skid_s_valid[c]),
          .s_ready(skid_s_ready[c]),
          .s_data (skid_s_data[c*(DATA_W+1)+:DATA_W+1]),
          .m_valid(m_chain_valid[c]),
          .m_ready(m_chain_ready[c]),
          .m_data ({m_chain_last[c], m_chain_data[c*DATA_W+:DATA_W]})
      );
    end

    // producer side
    for (p = 0; p < PRODUCERS; p = p + 1) begin : g_prod
      wire [CIDX_W-1:0] target = prod_route_head[p*CIDX_W+:CIDX_W];
      wire              matched = target < CONSUMERS && live[p*CONSUMERS+target];

      assign s_chain_ready[p]  = matched && skid_s_ready[target];
      assign prod_route_pop[p] = s_chain_valid[p] && s_chain_ready[p] && s_chain_last[p];
    end
  endgenerate

  // room by unit number, for the command processor's pair issue
  reg [`DBF_NUM_UNITS-1:0] out_room;
  reg [`DBF_NUM_UNITS-1:0] in_room;

  always @(*) begin
    out_room = {`DBF_NUM_UNITS{1'b0}};
    out_room[`DBF_UNIT_NTT] = !prod_route_full[PROD_NTT];
    out_room[`DBF_UNIT_EWU] = !prod_route_full[PROD_EWU];
    out_room[`DBF_UNIT_KXU] = !prod_route_full[PROD_KXU];
    out_room[`DBF_UNIT_P2U] = !prod_route_full[PROD_P2U];
    in_room = {`DBF_NUM_UNITS{1'b0}};
    in_room[`DBF_UNIT_EWU] = !cons_route_full[CONS_EWU];
    in_room[`DBF_UNIT_NTT] = !cons_route_full[CONS_NTT];
    in_room[`DBF_UNIT_P2U] = !cons_route_full[CONS_P2U];
  end

  assign chain_out_room = out_room;
  assign chain_in_room = in_room;

  assign route_overflow = chain_route_valid
      && (prod_route_full[route_producer] || cons_route_full[route_consumer]);

endmodule
