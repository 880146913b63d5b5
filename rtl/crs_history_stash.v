// Flop stash of history entries that have no slot in their four ways.
module crs_history_stash #(
    parameter STASH   = 8,
    parameter ENTRY_W = 273,
    parameter F_MAC   = 1,
    parameter F_AGE   = 257,
    parameter INDEX_W = (STASH > 1) ? $clog2(STASH) : 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] now,
    input wire [15:0] forget,

    input  wire [       47:0] find_mac,
    output reg                find_hit,
    output reg  [INDEX_W-1:0] find_index,
    output wire [ENTRY_W-1:0] find_entry,
    output reg  [INDEX_W-1:0] put_index,   // free entry, else the oldest
    output reg                put_live,    // put_index holds a live entry

    input wire               write,
    input wire [INDEX_W-1:0] write_index,
    input wire [ENTRY_W-1:0] write_entry
);

  localparam STAMP_W = 16;

  reg [  STASH-1:0] valid_reg;
  reg [ENTRY_W-1:0] entry_reg  [0:STASH-1];

  reg [STAMP_W-1:0] elapsed    [0:STASH-1];
  reg [  STASH-1:0] stale;
  reg [  STASH-1:0] live;
  reg [STAMP_W-1:0] oldest_age;

  // SEARCH
  always @(*) begin : b_search
    integer i;
    find_hit   = 1'b0;
    find_index = {INDEX_W{1'b0}};
    for (i = STASH - 1; i >= 0; i = i - 1) begin
      elapsed[i] = now - entry_reg[i][F_AGE+:STAMP_W];
      stale[i] = elapsed[i] >= forget;
      live[i] = valid_reg[i] && !stale[i];
      if (live[i] && (entry_reg[i][F_MAC+:48] == find_mac)) begin
        find_hit   = 1'b1;
        find_index = i[INDEX_W-1:0];
      end
    end
  end

  assign find_entry = entry_reg[find_index];

  // PLACE FOR AN EVICTED ENTRY
  // A linear scan is fine at eight entries, and it settles in the same cycle
  // as the way compare.
  always @(*) begin : b_put
    integer i;
    put_live   = 1'b1;
    put_index  = {INDEX_W{1'b0}};
    oldest_age = elapsed[0];
    for (i = 1; i < STASH; i = i + 1) begin
      if (elapsed[i] > oldest_age) begin
        oldest_age = elapsed[i];
        put_index  = i[INDEX_W-1:0];
      end
    end
    for (i = STASH - 1; i >= 0; i = i - 1) begin
      if (!live[i]) begin
        put_live  = 1'b0;
        put_index = i[INDEX_W-1:0];
      end
    end
  end

  // UPDATE
  // Stale entries are dropped as soon as they are seen, so a stamp never wraps
  // round into the live range.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STASH{1'b0}};
    end else begin
      valid_reg <= valid_reg & ~stale;
      if (write) begin
        valid_reg[write_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (write) begin
      entry_reg[write_index] <= write_entry;
    end
  end

endmodule
