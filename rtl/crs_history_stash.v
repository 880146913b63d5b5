// Flop stash of history entries that have no slot in their four ways.
module crs_history_stash #(
    parameter STASH   = 8,
    parameter ENTRY_W = 273,
    parameter F_MAC   = 1,
    parameter F_AGE   = 257,
    parameter AGE_W   = 17,
    parameter INDEX_W = (STASH > 1) ? $clog2(STASH) : 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             tick,
    input wire [AGE_W-1:0] now,
    input wire [AGE_W-1:0] forget,

    input  wire [       47:0] find_mac,
    output reg                find_hit,
    output reg  [INDEX_W-1:0] find_index,
    output wire [ENTRY_W-1:0] find_entry,
    output wire [  AGE_W-1:0] find_elapsed,
    output reg  [INDEX_W-1:0] put_index,     // free entry, else the oldest
    output reg                put_live,      // put_index holds a live entry

    output reg         move_valid,  // an entry waits for relocation
    output reg  [47:0] move_mac,
    output reg  [15:0] move_age,
    input  wire        claim,       // a relocation took the entry offered

    input wire               write,
    input wire               write_valid,  // low frees the entry
    input wire [INDEX_W-1:0] write_index,
    input wire [ENTRY_W-1:0] write_entry,

    output reg [INDEX_W:0] live_count,

    input  wire [INDEX_W-1:0] peek_index,
    output wire               peek_valid,
    output wire [ENTRY_W-1:0] peek_entry
);

  localparam STAMP_W = 16;

  reg [STASH-1:0] valid_reg;
  reg [INDEX_W-1:0] move_index;
  reg [STASH-1:0] tried_reg;  // relocated without success since the last tick
  reg [ENTRY_W-1:0] entry_reg[0:STASH-1];

  reg [AGE_W-1:0] elapsed[0:STASH-1];
  reg [STASH-1:0] stale;
  reg [STASH-1:0] live;
  reg [STASH*STASH-1:0] older;  // bit i*STASH+j: entry i is older than j, ties to the lower
  reg [STASH*STASH-1:0] older_reg;
  reg [STASH-1:0] ranked_reg;  // valid when older_reg was taken

  // SEARCH
  always @(*) begin : b_search
    integer i;
    find_hit   = 1'b0;
    find_index = {INDEX_W{1'b0}};
    for (i = STASH - 1; i >= 0; i = i - 1) begin
      elapsed[i] = now - entry_reg[i][F_AGE+:AGE_W];
      stale[i] = elapsed[i] >= forget;
      live[i] = valid_reg[i] && !stale[i];
      if (live[i] && (entry_reg[i][F_MAC+:48] == find_mac)) begin
        find_hit   = 1'b1;
        find_index = i[INDEX_W-1:0];
      end
    end
  end

  assign find_entry   = entry_reg[find_index];
  assign find_elapsed = elapsed[find_index];
  assign peek_valid   = valid_reg[peek_index];
  assign peek_entry   = entry_reg[peek_index];

  // AGE ORDER
  // All pairs are compared side by side, so the oldest entry is one compare
  // and one AND deep rather than a chain of eight. Ties go to the lower index,
  // which keeps the order strict and the oldest unique.
  always @(*) begin : b_order
    integer i;
    integer j;
    for (i = 0; i < STASH; i = i + 1) begin
      older[i*STASH+i] = 1'b1;
      for (j = 0; j < i; j = j + 1) begin
        older[j*STASH+i] = elapsed[j] >= elapsed[i];
        older[i*STASH+j] = elapsed[j] < elapsed[i];
      end
    end
  end

  always @(posedge clk) begin
    older_reg <= older;
  end

  // PLACE FOR AN EVICTED ENTRY
  reg [STASH-1:0] oldest;
  reg [STASH-1:0] free_first;

  always @(*) begin : b_put
    integer i;
    reg free_seen;
    free_seen = 1'b0;
    for (i = 0; i < STASH; i = i + 1) begin
      oldest[i] = &older[i*STASH+:STASH];
      free_first[i] = !live[i] && !free_seen;
      free_seen = free_seen || !live[i];
    end
    put_live  = &live;
    put_index = put_live ? encode(oldest) : encode(free_first);
  end

  // RELOCATION CANDIDATE
  // The oldest entry not yet tried goes first. The choice is made from
  // registered state, so it can be two cycles old when a relocation takes it.
  // That is safe because the relocation looks the entry up again by MAC and
  // moves nothing when it is gone or stale. An entry that was invalid a cycle
  // ago waits one cycle more, because the registered order still ranks it by
  // the stamp it held then, which may be unreset or not a tick count.
  wire [STASH-1:0] untried = valid_reg & ranked_reg & ~tried_reg;
  reg  [STASH-1:0] pick;

  always @(*) begin : b_pick
    integer i;
    for (i = 0; i < STASH; i = i + 1) begin
      pick[i] = untried[i] && (&(older_reg[i*STASH+:STASH] | ~untried));
    end
  end

  wire [INDEX_W-1:0] pick_index = encode(pick);

  always @(posedge clk) begin
    if (!rst_n) begin
      move_valid <= 1'b0;
      ranked_reg <= {STASH{1'b0}};
    end else begin
      move_valid <= |untried;
      ranked_reg <= valid_reg;
    end
    move_index <= pick_index;
    move_mac   <= entry_reg[pick_index][F_MAC+:48];
    move_age   <= entry_reg[pick_index][F_AGE+:STAMP_W];
  end

  function [INDEX_W-1:0] encode;
    input [STASH-1:0] onehot;
    integer i;
    begin
      encode = {INDEX_W{1'b0}};
      for (i = 0; i < STASH; i = i + 1) begin
        if (onehot[i]) encode = encode | i[INDEX_W-1:0];
      end
    end
  endfunction

  // UPDATE
  // Stale entries are dropped as soon as they are seen, so a stamp never wraps
  // round into the live range. A tick can free way slots, so it makes every
  // entry worth another relocation.
  always @(posedge clk) begin : b_update
    integer i;
    if (!rst_n) begin
      valid_reg <= {STASH{1'b0}};
      tried_reg <= {STASH{1'b0}};
    end else begin
      valid_reg <= valid_reg & ~stale;
      if (tick) tried_reg <= {STASH{1'b0}};
      for (i = 0; i < STASH; i = i + 1) begin
        if (claim && (move_index == i[INDEX_W-1:0])) tried_reg[i] <= 1'b1;
      end
      if (write) begin
        valid_reg[write_index] <= write_valid;
        tried_reg[write_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (write) begin
      entry_reg[write_index] <= write_entry;
    end
  end

  // FILL LEVEL
  reg [INDEX_W:0] live_sum;

  always @(*) begin : b_fill_sum
    integer i;
    live_sum = {(INDEX_W + 1) {1'b0}};
    for (i = 0; i < STASH; i = i + 1) live_sum = live_sum + {{INDEX_W{1'b0}}, live[i]};
  end

  always @(posedge clk) begin
    if (!rst_n) live_count <= {(INDEX_W + 1) {1'b0}};
    else live_count <= live_sum;
  end

endmodule
