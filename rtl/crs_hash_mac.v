// Row index of a MAC address in one way of a skewed hashed table.
`include "crs_defs.vh"

module crs_hash_mac #(
    parameter ROW_W = 8,
    parameter WAY   = 0
) (
    input  wire [     47:0] mac,
    output wire [ROW_W-1:0] row
);

  localparam MAC_W = 48;
  localparam ROUNDS = 4;
  localparam NIBBLES = MAC_W / 4;
  localparam FIELD_W = 8;  // row field of each way in the mixed MAC
  localparam ROTATE_NEAR = 7;
  localparam ROTATE_FAR = 22;
  localparam [63:0] KEY_STEP = 64'h9E37_79B9_7F4A_7C15;

  // Every way takes its row from one shared permutation of the MAC, so a set
  // of MACs that share all four rows can be built by running it backwards.
  // The rotations 7 and 22 keep the diffusion step invertible. Two distances
  // that are 1 and 2 modulo 3, such as 13 and 29, would not.
  function [3:0] sbox;
    input [3:0] value;
    begin
      case (value)
        4'h0: sbox = 4'hC;
        4'h1: sbox = 4'h5;
        4'h2: sbox = 4'h6;
        4'h3: sbox = 4'hB;
        4'h4: sbox = 4'h9;
        4'h5: sbox = 4'h0;
        4'h6: sbox = 4'hA;
        4'h7: sbox = 4'hD;
        4'h8: sbox = 4'h3;
        4'h9: sbox = 4'hE;
        4'hA: sbox = 4'hF;
        4'hB: sbox = 4'h8;
        4'hC: sbox = 4'h4;
        4'hD: sbox = 4'h7;
        4'hE: sbox = 4'h1;
        default: sbox = 4'h2;
      endcase
    end
  endfunction

  function [MAC_W-1:0] rotate;
    input [MAC_W-1:0] value;
    input integer distance;
    begin
      rotate = (value << distance) | (value >> (MAC_W - distance));
    end
  endfunction

  wire [MAC_W-1:0] state[0:ROUNDS];

  assign state[0] = mac;

  genvar r;
  genvar n;
  generate
    for (r = 0; r < ROUNDS; r = r + 1) begin : g_round
      localparam [63:0] PRODUCT = KEY_STEP * (r + 1);
      localparam [MAC_W-1:0] KEY = PRODUCT[MAC_W-1:0];
      wire [MAC_W-1:0] keyed = state[r] ^ KEY;
      wire [MAC_W-1:0] substituted;

      for (n = 0; n < NIBBLES; n = n + 1) begin : g_nibble
        assign substituted[n*4+:4] = sbox(keyed[n*4+:4]);
      end

      wire [MAC_W-1:0] near = rotate(substituted, ROTATE_NEAR);
      wire [MAC_W-1:0] far = rotate(substituted, ROTATE_FAR);

      assign state[r+1] = substituted ^ near ^ far;
    end
  endgenerate

  assign row = state[ROUNDS][WAY*FIELD_W+:ROW_W];

endmodule
