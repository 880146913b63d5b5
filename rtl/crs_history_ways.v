// Way RAMs of the history table with their bypass and slot choice.
`include "crs_defs.vh"

module crs_history_ways #(
    parameter WAYS = `CRS_WAYS,
    parameter ROWS = 256,
    parameter ROW_W = 8,
    parameter ENTRY_W = 273,
    parameter F_VALID = 0,
    parameter F_MAC = 1,
    parameter F_AGE = 257,
    parameter AGE_W = 17,
    parameter WAY_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire tick,
    input wire [AGE_W-1:0] now_ahead,
    input wire [AGE_W-1:0] forget,
    input wire init_busy,
    input wire [ROW_W-1:0] init_row,

    input wire                  s1_valid,
    input wire [WAYS*ROW_W-1:0] s1_rows,
    input wire [          47:0] s2_mac,
    input wire [WAYS*ROW_W-1:0] s3_rows,
    input wire [          47:0] s3_mac,

    input wire               way_write,     // stage 4 entry goes to its way
    input wire [  WAY_W-1:0] write_way,
    input wire [  ROW_W-1:0] write_row,
    input wire [ENTRY_W-1:0] write_entry,
    input wire [  AGE_W-1:0] write_elapsed,

    input  wire             sweep_read,
    input  wire [ WAYS-1:0] sweep_write,
    input  wire [ROW_W-1:0] sweep_row,
    output wire             ram_idle,
    output reg  [ WAYS-1:0] sweep_stale,

    output wire [WAYS*ENTRY_W-1:0] slot_entries,
    output wire [       AGE_W-1:0] oldest_key,
    output reg  [       WAY_W-1:0] pick_way,
    output reg                     pick_hit,
    output reg                     pick_evict
);

  localparam MAC_W = 48;

  genvar way;

  // WRITE STAGES 5 TO 7
  reg               s5_write_reg;
  reg               s6_write_reg;
  reg               s7_write_reg;
  reg               s6_defer_reg;  // write lost its cycle to a read
  reg [  WAY_W-1:0] s5_way_reg;
  reg [  WAY_W-1:0] s6_way_reg;
  reg [  WAY_W-1:0] s7_way_reg;
  reg [  ROW_W-1:0] s5_row_reg;
  reg [  ROW_W-1:0] s6_row_reg;
  reg [  ROW_W-1:0] s7_row_reg;
  reg [ENTRY_W-1:0] s5_entry_reg;
  reg [ENTRY_W-1:0] s6_entry_reg;
  reg [ENTRY_W-1:0] s7_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_write_reg <= 1'b0;
      s6_write_reg <= 1'b0;
      s7_write_reg <= 1'b0;
      s6_defer_reg <= 1'b0;
    end else begin
      s5_write_reg <= way_write;
      s6_write_reg <= s5_write_reg;
      s7_write_reg <= s6_write_reg;
      s6_defer_reg <= s5_write_reg && s1_valid;
    end
  end

  always @(posedge clk) begin
    s5_way_reg   <= write_way;
    s5_row_reg   <= write_row;
    s5_entry_reg <= write_entry;
    s6_way_reg   <= s5_way_reg;
    s6_row_reg   <= s5_row_reg;
    s6_entry_reg <= s5_entry_reg;
    s7_way_reg   <= s6_way_reg;
    s7_row_reg   <= s6_row_reg;
    s7_entry_reg <= s6_entry_reg;
  end

  assign ram_idle = !init_busy && !s1_valid && !s5_write_reg && !(s6_write_reg && s6_defer_reg);

  // WAY RAMS
  reg  [        WAYS-1:0] ram_ce;
  reg  [        WAYS-1:0] ram_we;
  reg  [  WAYS*ROW_W-1:0] ram_addr;
  reg  [WAYS*ENTRY_W-1:0] ram_wdata;
  wire [WAYS*ENTRY_W-1:0] ram_rdata;

  // Reads take priority, so a stage 5 write that meets the read of the op
  // four cycles younger lands one cycle later from stage 6. No read can
  // fall in that cycle, because ops issue at least two cycles apart.
  always @(*) begin : b_ram_port
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      ram_ce[w] = 1'b0;
      ram_we[w] = 1'b0;
      ram_addr[w*ROW_W+:ROW_W] = s1_rows[w*ROW_W+:ROW_W];
      ram_wdata[w*ENTRY_W+:ENTRY_W] = s5_entry_reg;
      if (init_busy) begin
        ram_ce[w] = 1'b1;
        ram_we[w] = 1'b1;
        ram_addr[w*ROW_W+:ROW_W] = init_row;
        ram_wdata[w*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end else if (s1_valid) begin
        ram_ce[w] = 1'b1;
      end else if (s5_write_reg && (s5_way_reg == w[WAY_W-1:0])) begin
        ram_ce[w] = 1'b1;
        ram_we[w] = 1'b1;
        ram_addr[w*ROW_W+:ROW_W] = s5_row_reg;
      end else if (s6_write_reg && s6_defer_reg && (s6_way_reg == w[WAY_W-1:0])) begin
        ram_ce[w] = 1'b1;
        ram_we[w] = 1'b1;
        ram_addr[w*ROW_W+:ROW_W] = s6_row_reg;
        ram_wdata[w*ENTRY_W+:ENTRY_W] = s6_entry_reg;
      end else if (sweep_read || sweep_write[w]) begin
        ram_ce[w] = 1'b1;
        ram_we[w] = sweep_write[w];
        ram_addr[w*ROW_W+:ROW_W] = sweep_row;
        ram_wdata[w*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end
    end
  end

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      crs_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (ram_ce[way]),
          .we   (ram_we[way]),
          .addr (ram_addr[way*ROW_W+:ROW_W]),
          .wdata(ram_wdata[way*ENTRY_W+:ENTRY_W]),
          .rdata(ram_rdata[way*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // STAGE 2 SLOT ATTRIBUTES
  reg [      WAYS-1:0] s3_ram_match_reg;
  reg [      WAYS-1:0] s3_ram_stale_reg;
  reg [WAYS*AGE_W-1:0] s3_ram_elapsed_reg;
  reg [      WAYS-1:0] ram_match;
  reg [      WAYS-1:0] ram_stale;
  reg [WAYS*AGE_W-1:0] ram_elapsed;

  always @(*) begin : b_slot_attr
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      ram_match[w] = ram_rdata[w*ENTRY_W+F_MAC+:MAC_W] == s2_mac;
      ram_elapsed[w*AGE_W+:AGE_W] = now_ahead - ram_rdata[w*ENTRY_W+F_AGE+:AGE_W];
      ram_stale[w] = ram_elapsed[w*AGE_W+:AGE_W] >= forget;
    end
  end

  always @(posedge clk) begin
    s3_ram_match_reg   <= ram_match;
    s3_ram_stale_reg   <= ram_stale;
    s3_ram_elapsed_reg <= ram_elapsed;
  end

  // STAGE 3 BYPASS AND SLOT CHOICE
  // The read data is still held in this cycle, because the next op reads two
  // cycles after this one at the earliest. Ops in stages 5 to 7 have entries
  // that this op's read may have missed, and the youngest of them wins. Each
  // carries its age against the current tick count, so an entry written just
  // before a tick is aged like one already in the RAM.
  reg  [  AGE_W-1:0] s5_elapsed_reg;
  reg  [  AGE_W-1:0] s6_elapsed_reg;
  reg  [  AGE_W-1:0] s7_elapsed_reg;
  wire               s5_stale = s5_elapsed_reg >= forget;
  wire               s6_stale = s6_elapsed_reg >= forget;
  wire               s7_stale = s7_elapsed_reg >= forget;

  reg  [ENTRY_W-1:0] slot_entry                          [0:WAYS-1];
  reg  [   WAYS-1:0] slot_flight;
  reg  [   WAYS-1:0] slot_hit;
  reg  [   WAYS-1:0] slot_free;
  reg  [  AGE_W-1:0] slot_key                            [0:WAYS-1];
  reg  [  ROW_W-1:0] slot_row;
  reg                slot_match;
  reg                slot_stale;
  reg  [  AGE_W-1:0] flight_elapsed;
  reg                flight_stale;
  wire [  WAY_W-1:0] pick_oldest;

  wire [  WAY_W-1:0] first_hit = first_way(slot_hit);
  wire [  WAY_W-1:0] first_free = first_way(slot_free);

  always @(*) begin : b_slot_pick
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      slot_row = s3_rows[w*ROW_W+:ROW_W];
      slot_flight[w] = 1'b1;
      flight_elapsed = s5_elapsed_reg;
      flight_stale = s5_stale;
      if (s5_write_reg && (s5_way_reg == w[WAY_W-1:0]) && (s5_row_reg == slot_row)) begin
        slot_entry[w] = s5_entry_reg;
      end else if (s6_write_reg && (s6_way_reg == w[WAY_W-1:0]) && (s6_row_reg == slot_row)) begin
        slot_entry[w]  = s6_entry_reg;
        flight_elapsed = s6_elapsed_reg;
        flight_stale   = s6_stale;
      end else if (s7_write_reg && (s7_way_reg == w[WAY_W-1:0]) && (s7_row_reg == slot_row)) begin
        slot_entry[w]  = s7_entry_reg;
        flight_elapsed = s7_elapsed_reg;
        flight_stale   = s7_stale;
      end else begin
        slot_entry[w]  = ram_rdata[w*ENTRY_W+:ENTRY_W];
        slot_flight[w] = 1'b0;
      end

      slot_match   = slot_flight[w] ? (slot_entry[w][F_MAC+:MAC_W] == s3_mac) : s3_ram_match_reg[w];
      slot_stale   = slot_flight[w] ? flight_stale : s3_ram_stale_reg[w];
      slot_key[w]  = slot_flight[w] ? flight_elapsed : s3_ram_elapsed_reg[w*AGE_W+:AGE_W];
      slot_hit[w]  = slot_entry[w][F_VALID] && slot_match && !slot_stale;
      slot_free[w] = !slot_entry[w][F_VALID] || slot_stale;
    end
  end

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_slot
      assign slot_entries[way*ENTRY_W+:ENTRY_W] = slot_entry[way];
    end
  endgenerate

  // oldest live slot, ties to the lower way
  generate
    if (WAYS == 4) begin : g_oldest4
      wire [WAY_W-1:0] pick_low = (slot_key[1] > slot_key[0]) ? 2'd1 : 2'd0;
      wire [WAY_W-1:0] pick_high = (slot_key[3] > slot_key[2]) ? 2'd3 : 2'd2;
      assign pick_oldest = (slot_key[pick_high] > slot_key[pick_low]) ? pick_high : pick_low;
    end else begin : g_oldest2
      assign pick_oldest = (slot_key[1] > slot_key[0]) ? 1'b1 : 1'b0;
    end
  endgenerate

  assign oldest_key = slot_key[pick_oldest];

  always @(*) begin
    pick_hit   = |slot_hit;
    pick_evict = 1'b0;
    if (pick_hit) begin
      pick_way = first_hit;
    end else if (|slot_free) begin
      pick_way = first_free;
    end else begin
      pick_way   = pick_oldest;
      pick_evict = 1'b1;
    end
  end

  function [WAY_W-1:0] first_way;
    input [WAYS-1:0] set;
    integer i;
    begin
      first_way = {WAY_W{1'b0}};
      for (i = WAYS - 1; i >= 0; i = i - 1) begin
        if (set[i]) first_way = i[WAY_W-1:0];
      end
    end
  endfunction

  // SWEEP VIEW
  // A slot written by an op after the sweep read it is left alone.
  always @(*) begin : b_sweep_view
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      sweep_stale[w] = ram_rdata[w*ENTRY_W+F_VALID] &&
          ram_stale[w] &&
          !(s5_write_reg && (s5_way_reg == w[WAY_W-1:0]) && (s5_row_reg == sweep_row)) &&
          !(s6_write_reg && (s6_way_reg == w[WAY_W-1:0]) && (s6_row_reg == sweep_row)) &&
          !(s7_write_reg && (s7_way_reg == w[WAY_W-1:0]) && (s7_row_reg == sweep_row));
    end
  end

  // AGES IN FLIGHT
  always @(posedge clk) begin
    s5_elapsed_reg <= write_elapsed;
    s6_elapsed_reg <= s5_elapsed_reg + {{(AGE_W - 1) {1'b0}}, tick};
    s7_elapsed_reg <= s6_elapsed_reg + {{(AGE_W - 1) {1'b0}}, tick};
  end

endmodule
