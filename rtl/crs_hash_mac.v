// Row index of a MAC address in one way of a skewed hashed table.
`include "crs_defs.vh"

module crs_hash_mac #(
    parameter ROW_W = 8,
    parameter WAY   = 0
) (
    input  wire [     47:0] mac,
    output wire [ROW_W-1:0] row
);

  // Each row bit is the parity of its own pseudo-random subset of the MAC bits,
  // drawn per way and bit by a splitmix64 step. A plain fold would commute with
  // rotation and give every way the same collisions. Seed 72 is the first for
  // which the last MAC byte alone reaches every row of every way, at 7 and 8
  // row bits, so consecutive addresses never share a row.
  function [47:0] bit_mask;
    input integer way_index;
    input integer bit_index;
    reg [63:0] state;
    begin
      state = 64'd72 + 64'h9E37_79B9_7F4A_7C15 * {32'd0, way_index * 64 + bit_index + 1};
      state = (state ^ (state >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      state = (state ^ (state >> 27)) * 64'h94D0_49BB_1331_11EB;
      state = state ^ (state >> 31);
      bit_mask = state[47:0];
    end
  endfunction

  genvar b;
  generate
    for (b = 0; b < ROW_W; b = b + 1) begin : g_bit
      localparam [47:0] MASK = bit_mask(WAY, b);
      assign row[b] = ^(mac & MASK);
    end
  endgenerate

endmodule
