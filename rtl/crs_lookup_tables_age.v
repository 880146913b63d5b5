// Age check of the candidate and stash entries of one node or proxy table.
`include "crs_defs.vh"

module crs_lookup_tables_age #(
    parameter DATA_W    = 116,
    parameter STAMP_AT  = 32,   // last-seen stamp, of port A for a node
    parameter TWO_PORTS = 1,    // a port B stamp follows, and seen bits sit at SEEN_AT
    parameter SEEN_AT   = 64,
    parameter PINNED    = 0,    // the bit at PIN_AT pins an entry
    parameter PIN_AT    = 0
) (
    input  wire [           `CRS_STAMP_W-1:0] now,
    input  wire [           `CRS_STAMP_W-1:0] forget,
    input  wire [       `CRS_WAYS*DATA_W-1:0] way_data,
    input  wire [      `CRS_STASH*DATA_W-1:0] stash_data,
    output wire [              `CRS_WAYS-1:0] way_fresh,
    output wire [              `CRS_WAYS-1:0] way_keep,
    output wire [ `CRS_WAYS*`CRS_STAMP_W-1:0] way_age,
    output wire [             `CRS_STASH-1:0] stash_fresh,
    output wire [             `CRS_STASH-1:0] stash_keep,
    output wire [`CRS_STASH*`CRS_STAMP_W-1:0] stash_age
);

  localparam STAMP_W = `CRS_STAMP_W;
  localparam ENTRIES = `CRS_WAYS + `CRS_STASH;

  // An entry is fresh while a port that saw it did so within the forget time,
  // and its age is that of the port that saw it last. A proxy has one port.
  // Stamps wrap, so the sweep must remove an expired entry before its age
  // wraps past the forget time.
  function [STAMP_W:0] age_check;  // fresh, age
    input seen_a;
    input [STAMP_W-1:0] stamp_a;
    input seen_b;
    input [STAMP_W-1:0] stamp_b;
    input [STAMP_W-1:0] now_stamp;
    input [STAMP_W-1:0] forget_ticks;
    reg [STAMP_W-1:0] age_a;
    reg [STAMP_W-1:0] age_b;
    begin
      age_a = now_stamp - stamp_a;
      age_b = now_stamp - stamp_b;
      age_check[STAMP_W] = (seen_a && (age_a < forget_ticks)) || (seen_b && (age_b < forget_ticks));
      age_check[STAMP_W-1:0] = (!seen_a || (seen_b && (age_b < age_a))) ? age_b : age_a;
    end
  endfunction

  wire [ENTRIES*DATA_W-1:0] entry_data = {stash_data, way_data};
  wire [ENTRIES-1:0] entry_fresh;
  wire [ENTRIES-1:0] entry_keep;
  wire [ENTRIES*STAMP_W-1:0] entry_age;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [DATA_W-1:0] fields = entry_data[e*DATA_W+:DATA_W];
      wire seen_a;
      wire seen_b;
      wire [STAMP_W-1:0] stamp_b;
      wire [STAMP_W:0] check;

      if (TWO_PORTS != 0) begin : g_two
        assign seen_a  = fields[SEEN_AT];
        assign seen_b  = fields[SEEN_AT+1];
        assign stamp_b = fields[STAMP_AT+STAMP_W+:STAMP_W];
      end else begin : g_one
        assign seen_a  = 1'b1;
        assign seen_b  = 1'b0;
        assign stamp_b = fields[STAMP_AT+:STAMP_W];
      end

      assign check = age_check(seen_a, fields[STAMP_AT+:STAMP_W], seen_b, stamp_b, now, forget);
      assign entry_fresh[e] = check[STAMP_W];
      assign entry_age[e*STAMP_W+:STAMP_W] = check[STAMP_W-1:0];
      assign entry_keep[e] = (PINNED != 0) && fields[PIN_AT];
    end
  endgenerate

  assign way_fresh   = entry_fresh[`CRS_WAYS-1:0];
  assign way_keep    = entry_keep[`CRS_WAYS-1:0];
  assign way_age     = entry_age[`CRS_WAYS*STAMP_W-1:0];
  assign stash_fresh = entry_fresh[ENTRIES-1:`CRS_WAYS];
  assign stash_keep  = entry_keep[ENTRIES-1:`CRS_WAYS];
  assign stash_age   = entry_age[ENTRIES*STAMP_W-1:`CRS_WAYS*STAMP_W];

endmodule
