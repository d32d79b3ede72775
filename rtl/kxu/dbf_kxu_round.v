module dbf_kxu_round (
    input  wire [1599:0] state_in,
    input  wire [  63:0] round_constant,
    output wire [1599:0] state_out
);

  localparam LANE_W = 64;

  // rho offsets by lane index x + 5 y
  function automatic integer rho_offset;
    input integer lane;
    begin
      case (lane)
        0: rho_offset = 0;
        1: rho_offset = 1;
        2: rho_offset = 62;
        3: rho_offset = 28;
        4: rho_offset = 27;
        5: rho_offset = 36;
        6: rho_offset = 44;
        7: rho_offset = 6;
        8: rho_offset = 55;
        9: rho_offset = 20;
        10: rho_offset = 3;
        11: rho_offset = 10;
        12: rho_offset = 43;
        13: rho_offset = 25;
        14: rho_offset = 39;
        15: rho_offset = 41;
        16: rho_offset = 45;
        17: rho_offset = 15;
        18: rho_offset = 21;
        19: rho_offset = 8;
        20: rho_offset = 18;
        21: rho_offset = 2;
        22: rho_offset = 61;
        23: rho_offset = 56;
        default: rho_offset = 14;
      endcase
    end
  endfunction

  // pi moves lane (x, y) to (y, 2x + 3y)
  function automatic integer pi_target;
    input integer lane;
    begin
      pi_target = (lane / 5) + 5 * ((2 * (lane % 5) + 3 * (lane / 5)) % 5);
    end
  endfunction

  wire [LANE_W-1:0] lane_in[0:24];
  wire [LANE_W-1:0] column[0:4];
  wire [LANE_W-1:0] column_mix[0:4];
  wire [LANE_W-1:0] moved[0:24];
  wire [LANE_W-1:0] lane_out[0:24];

  genvar x;
  genvar lane;
  generate
    for (lane = 0; lane < 25; lane = lane + 1) begin : g_split
      assign lane_in[lane] = state_in[lane*LANE_W+:LANE_W];
    end

    // theta
    for (x = 0; x < 5; x = x + 1) begin : g_column
      assign column[x] = lane_in[x] ^ lane_in[x+5] ^ lane_in[x+10] ^ lane_in[x+15] ^ lane_in[x+20];
    end
    for (x = 0; x < 5; x = x + 1) begin : g_column_mix
      assign column_mix[x] = column[(x+4)%5]
          ^ (column[(x+1)%5] << 1) ^ (column[(x+1)%5] >> (LANE_W - 1));
    end

    for (lane = 0; lane < 25; lane = lane + 1) begin : g_lane
      localparam integer OFFSET = rho_offset(lane);
      localparam integer TARGET = pi_target(lane);
      localparam integer NEXT1 = 5 * (lane / 5) + (lane % 5 + 1) % 5;
      localparam integer NEXT2 = 5 * (lane / 5) + (lane % 5 + 2) % 5;
      wire [LANE_W-1:0] theta_lane = lane_in[lane] ^ column_mix[lane%5];

      // rho and pi
      if (OFFSET == 0) begin : g_plain
        assign moved[TARGET] = theta_lane;
      end else begin : g_rotate
        assign moved[TARGET] = (theta_lane << OFFSET) | (theta_lane >> (LANE_W - OFFSET));
      end

      // chi, and iota on lane 0
      if (lane == 0) begin : g_iota
        assign lane_out[lane] = moved[lane] ^ (~moved[NEXT1] & moved[NEXT2]) ^ round_constant;
      end else begin : g_chi
        assign lane_out[lane] = moved[lane] ^ (~moved[NEXT1] & moved[NEXT2]);
      end

      assign state_out[lane*LANE_W+:LANE_W] = lane_out[lane];
    end
  endgenerate

endmodule
