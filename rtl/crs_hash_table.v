// Four-way skewed hashed table of MAC-keyed entries with a stash, relocation and an aging sweep.
`include "crs_defs.vh"

module crs_hash_table #(
    parameter ROWS       = 128,
    parameter ROW_W      = 7,
    parameter DATA_W     = 67,
    parameter STASH      = 8,
    parameter STASH_W    = 3,
    parameter BUF_DEPTH  = 4,
    parameter BUF_CNT_W  = 3,
    parameter WALK       = 0,    // proxy walk in use
    parameter MARK_AT    = 0,    // walk mark in the data, with WALK
    parameter SWEEP_WAIT = 16    // cycles before the sweep takes precedence
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    input wire lk_valid,  // RAM read this cycle
    input wire [47:0] lk_mac,
    input wire lk_direct,  // read lk_row in every way, not the hashed rows
    input wire [ROW_W-1:0] lk_row,
    output wire res_hit,  // result of the previous cycle's lookup
    output wire res_free,
    output wire res_stash,  // result slot is a stash entry
    output wire [1:0] res_way,
    output wire [ROW_W-1:0] res_row,
    output wire [STASH_W-1:0] res_index,
    output wire [DATA_W-1:0] res_data,
    output wire res_reuse,  // chosen free slot still holds a stale entry
    output wire [`CRS_WAYS*DATA_W-1:0] way_data,  // candidate data, for the age check
    input wire [`CRS_WAYS-1:0] way_fresh,  // candidate not past its forget time
    input wire [`CRS_WAYS-1:0] way_keep,  // candidate is never moved, swept or reused
    output wire [STASH*DATA_W-1:0] stash_data,
    input wire [STASH-1:0] stash_fresh,
    input wire [STASH-1:0] stash_keep,
    input wire [`CRS_WAYS*`CRS_STAMP_W-1:0] way_age,  // ticks since the candidate was last seen
    input wire [STASH*`CRS_STAMP_W-1:0] stash_age,
    input wire peek_stash,  // slot shown on peek_entry in the result cycle of a direct read
    input wire [1:0] peek_way,
    input wire [STASH_W-1:0] peek_index,
    output wire [48+DATA_W:0] peek_entry,  // live bit, MAC, data

    input  wire               wr_valid,
    input  wire               wr_stash,
    input  wire [        1:0] wr_way,
    input  wire [  ROW_W-1:0] wr_row,
    input  wire [STASH_W-1:0] wr_index,
    input  wire               wr_live,
    input  wire [       47:0] wr_mac,
    input  wire [ DATA_W-1:0] wr_data,
    output wire               wr_room,   // two or more buffer entries free

    input  wire relocate_slot,  // issue slot that no op takes
    input  wire sweep_hold,     // an op is between its read result and its write
    output wire live_drop,      // one live entry left the table

    input  wire        walk_start,
    output wire        walk_valid,
    output wire [47:0] walk_mac,
    input  wire        walk_ready,
    output wire        walk_done,
    output wire        walk_begin,  // a walk starts in this cycle
    output wire [ 1:0] walk_mark    // mark for an entry learned in this cycle
);

  localparam WAYS = `CRS_WAYS;
  localparam WAY_W = 2;
  localparam ENTRY_W = 1 + 48 + DATA_W;
  localparam E_LIVE = ENTRY_W - 1;
  localparam integer ROW_LAST = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = ROW_LAST[ROW_W-1:0];
  // Relocation and the sweep post only while the buffer keeps room for the
  // two ops that may still post after them, so they never hold an op back.
  localparam integer BACKGROUND_ROOM = BUF_DEPTH - 3;
  localparam [BUF_CNT_W-1:0] BACKGROUND_LIMIT = BACKGROUND_ROOM[BUF_CNT_W-1:0];

  // INIT WALK
  reg             init_busy_reg;
  reg [ROW_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_row_reg  <= {ROW_W{1'b0}};
    end else if (init_busy_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW) init_busy_reg <= 1'b0;
    end
  end

  assign init_done = !init_busy_reg;

  // STASH
  // MACs and data are held in the stash rows at the end of the file.
  reg  [   STASH-1:0] stash_live_reg;
  wire [STASH*48-1:0] stash_macs;

  genvar s;

  // RELOCATION START
  // A relocation runs like an op issued in the free slot: ways read one cycle
  // later, decision and writes one cycle after that. It moves one stash entry,
  // chosen round robin, that is live, fresh and not pinned.
  wire [STASH-1:0] movable = stash_live_reg & stash_fresh & ~stash_keep;
  reg [STASH_W-1:0] move_next_reg;
  reg [STASH_W-1:0] move_pick;
  reg [STASH_W-1:0] move_probe;
  integer step;

  always @(*) begin
    move_pick = move_next_reg;
    for (step = STASH - 1; step >= 0; step = step - 1) begin
      move_probe = move_next_reg + step[STASH_W-1:0];
      if (movable[move_probe]) move_pick = move_probe;
    end
  end

  reg [BUF_CNT_W-1:0] buf_count_reg;
  reg walk_busy_reg;
  wire sweep_due;
  wire move_start = relocate_slot && (|movable) && (buf_count_reg <= BACKGROUND_LIMIT) &&
      !init_busy_reg && !sweep_due;
  reg move_read_reg;
  reg [STASH_W-1:0] move_index_reg;
  reg [47:0] move_mac_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      move_read_reg <= 1'b0;
      move_next_reg <= {STASH_W{1'b0}};
    end else begin
      move_read_reg <= move_start;
      if (move_start) move_next_reg <= move_pick + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (move_start) begin
      move_index_reg <= move_pick;
      move_mac_reg   <= stash_macs[move_pick*48+:48];
    end
  end

  // READ SOURCE
  // Lookups own the RAM read port, then relocation reads, then the write
  // buffer drain. A walk and then the sweep read only when the buffer is
  // empty, and a sweep that is due goes before the walk. The sweep reads its
  // row again only after the result of the last read, or the row count would
  // run one ahead of the rows read.
  wire walk_want;
  reg rd_sweep_reg;
  wire background = !init_busy_reg && !lk_valid && !move_read_reg;
  wire drain = (buf_count_reg != 0) && background;
  wire walk_read = walk_want && !sweep_due && background && (buf_count_reg == 0);
  wire sweep_read = (!walk_want || sweep_due) && !rd_sweep_reg && background &&
      (buf_count_reg == 0);
  wire read = lk_valid || move_read_reg || walk_read || sweep_read;
  wire direct = lk_valid && lk_direct;
  wire [47:0] read_mac = move_read_reg ? move_mac_reg : lk_mac;
  reg [ROW_W-1:0] sweep_row_reg;
  reg [ROW_W-1:0] walk_row_reg;
  reg [47:0] rd_mac_reg;
  reg rd_move_reg;
  reg rd_walk_reg;
  reg rd_direct_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_move_reg   <= 1'b0;
      rd_walk_reg   <= 1'b0;
      rd_sweep_reg  <= 1'b0;
      rd_direct_reg <= 1'b0;
    end else begin
      rd_move_reg   <= move_read_reg;
      rd_walk_reg   <= walk_read;
      rd_sweep_reg  <= sweep_read;
      rd_direct_reg <= direct;
    end
  end

  always @(posedge clk) begin
    if (read) rd_mac_reg <= read_mac;
  end

  // WRITE BUFFER
  reg     [    WAY_W-1:0] buf_way_reg                                               [0:BUF_DEPTH-1];
  reg     [    ROW_W-1:0] buf_row_reg                                               [0:BUF_DEPTH-1];
  reg     [  ENTRY_W-1:0] buf_entry_reg                                             [0:BUF_DEPTH-1];
  reg                     post_valid;
  reg     [    WAY_W-1:0] post_way;
  reg     [    ROW_W-1:0] post_row;
  reg     [  ENTRY_W-1:0] post_entry;

  wire    [BUF_CNT_W-1:0] fill_index = drain ? buf_count_reg - 1'b1 : buf_count_reg;
  integer                 i;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_count_reg <= {BUF_CNT_W{1'b0}};
    end else begin
      buf_count_reg <= buf_count_reg - {{(BUF_CNT_W - 1) {1'b0}}, drain}
          + {{(BUF_CNT_W - 1) {1'b0}}, post_valid};
    end
  end

  always @(posedge clk) begin
    if (drain) begin
      for (i = 0; i < BUF_DEPTH - 1; i = i + 1) begin
        buf_way_reg[i]   <= buf_way_reg[i+1];
        buf_row_reg[i]   <= buf_row_reg[i+1];
        buf_entry_reg[i] <= buf_entry_reg[i+1];
      end
    end
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (post_valid && (fill_index == i[BUF_CNT_W-1:0])) begin
        buf_way_reg[i]   <= post_way;
        buf_row_reg[i]   <= post_row;
        buf_entry_reg[i] <= post_entry;
      end
    end
  end

  assign wr_room = buf_count_reg <= BUF_DEPTH - 2;

  // WAYS
  wire [  ROW_W-1:0] hash_row  [0:WAYS-1];
  reg  [  ROW_W-1:0] rd_row_reg[0:WAYS-1];
  wire [ENTRY_W-1:0] ram_rdata [0:WAYS-1];
  reg  [ENTRY_W-1:0] merged    [0:WAYS-1];
  wire [   WAYS-1:0] way_live;
  wire [   WAYS-1:0] way_same;
  wire [   WAYS-1:0] way_hit;
  wire [   WAYS-1:0] way_free;
  wire [   WAYS-1:0] way_stale;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire drain_here = drain && (buf_way_reg[0] == w);
      wire ram_ce = init_busy_reg || read || drain_here;
      wire ram_we = init_busy_reg || drain_here;
      wire [ROW_W-1:0] read_row = sweep_read ? sweep_row_reg : walk_read ? walk_row_reg :
          direct ? lk_row : hash_row[w];
      wire [ROW_W-1:0] ram_addr = init_busy_reg ? init_row_reg : read ? read_row : buf_row_reg[0];
      wire [ENTRY_W-1:0] ram_wdata = init_busy_reg ? {ENTRY_W{1'b0}} : buf_entry_reg[0];

      crs_hash_mac #(
          .ROW_W(ROW_W),
          .WAY  (w)
      ) u_hash (
          .mac(read_mac),
          .row(hash_row[w])
      );

      crs_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[w])
      );

      always @(posedge clk) begin
        if (read) rd_row_reg[w] <= read_row;
      end

      // Newest buffered write to this slot wins over the RAM contents.
      integer slot;

      always @(*) begin
        merged[w] = ram_rdata[w];
        for (slot = 0; slot < BUF_DEPTH; slot = slot + 1) begin
          if ((slot < buf_count_reg) && (buf_way_reg[slot] == w)
              && (buf_row_reg[slot] == rd_row_reg[w]))
            merged[w] = buf_entry_reg[slot];
        end
      end

      // An entry past its forget time counts as absent before the sweep removes it.
      assign way_live[w] = merged[w][E_LIVE];
      assign way_same[w] = way_live[w] && (merged[w][DATA_W+:48] == rd_mac_reg);
      assign way_hit[w] = way_same[w] && way_fresh[w];
      assign way_stale[w] = way_live[w] && !way_fresh[w] && !way_keep[w];
      assign way_free[w] = !way_live[w] || way_stale[w];
      assign way_data[w*DATA_W+:DATA_W] = merged[w][DATA_W-1:0];
    end
  endgenerate

  // STASH SEARCH
  wire [STASH-1:0] stash_same;
  wire [STASH-1:0] stash_hit;
  wire [STASH-1:0] stash_stale;
  wire [STASH-1:0] stash_free;

  generate
    for (s = 0; s < STASH; s = s + 1) begin : g_stash
      assign stash_same[s]  = stash_live_reg[s] && (stash_macs[s*48+:48] == rd_mac_reg);
      assign stash_hit[s]   = stash_same[s] && stash_fresh[s];
      assign stash_stale[s] = stash_live_reg[s] && !stash_fresh[s] && !stash_keep[s];
      assign stash_free[s]  = !stash_live_reg[s] || stash_stale[s];
    end
  endgenerate

  // RESULT
  // A stale copy of the same MAC is reused first, so a MAC never holds two
  // slots. Ways come before the stash.
  wire [WAYS-1:0] way_pick = (|(way_free & way_same)) ? (way_free & way_same) : way_free;
  wire [  STASH-1:0] stash_pick = (|(stash_free & stash_same)) ? (stash_free & stash_same) :
      stash_free;
  reg [WAY_W-1:0] hit_way;
  reg [WAY_W-1:0] free_way;
  reg [STASH_W-1:0] hit_index;
  reg [STASH_W-1:0] free_index;
  integer way_index;
  integer stash_index;

  always @(*) begin
    hit_way  = {WAY_W{1'b0}};
    free_way = {WAY_W{1'b0}};
    for (way_index = WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      if (way_hit[way_index]) hit_way = way_index[WAY_W-1:0];
      if (way_pick[way_index]) free_way = way_index[WAY_W-1:0];
    end
    hit_index  = {STASH_W{1'b0}};
    free_index = {STASH_W{1'b0}};
    for (stash_index = STASH - 1; stash_index >= 0; stash_index = stash_index - 1) begin
      if (stash_hit[stash_index]) hit_index = stash_index[STASH_W-1:0];
      if (stash_pick[stash_index]) free_index = stash_index[STASH_W-1:0];
    end
  end

  wire way_any_hit = |way_hit;
  wire way_any_free = |way_free;

  assign res_hit   = way_any_hit || (|stash_hit);
  assign res_free  = way_any_free || (|stash_free);
  assign res_stash = res_hit ? !way_any_hit : !way_any_free;
  assign res_way   = way_any_hit ? hit_way : free_way;
  assign res_row   = rd_row_reg[res_way];
  assign res_index = res_hit ? hit_index : free_index;
  assign res_reuse = res_stash ? stash_live_reg[res_index] : way_live[res_way];

  // SLOT READ
  // A slot read has its result cycle to itself, so it shares the entry select
  // with the lookup result.
  wire pick_stash = rd_direct_reg ? peek_stash : res_stash;
  wire [WAY_W-1:0] pick_way = rd_direct_reg ? peek_way : res_way;
  wire [STASH_W-1:0] pick_index = rd_direct_reg ? peek_index : res_index;
  wire [ENTRY_W-1:0] picked = pick_stash ? {
    stash_live_reg[pick_index], stash_macs[pick_index*48+:48], stash_data[pick_index*DATA_W+:DATA_W]
  } : merged[pick_way];

  assign res_data   = picked[DATA_W-1:0];
  assign peek_entry = picked;

  // RELOCATION
  // The entry goes to a free or stale candidate if there is one. Otherwise it
  // trades places with the live entry of one candidate, taken in turn, which
  // then waits in the stash. A pinned entry is never displaced, and neither is
  // one seen as recently as the mover, so ages fall along a chain of swaps and
  // entries that share their candidates stop trading places.
  localparam STAMP_W = `CRS_STAMP_W;
  reg [WAY_W-1:0] swap_way_reg;
  wire             move_alive = rd_move_reg && movable[move_index_reg]
      && (stash_macs[move_index_reg*48+:48] == rd_mac_reg);
  wire swap_older = way_age[swap_way_reg*STAMP_W+:STAMP_W] >
      stash_age[move_index_reg*STAMP_W+:STAMP_W];
  wire move_swap = !way_any_free && !way_keep[swap_way_reg] && swap_older;
  wire [WAY_W-1:0] move_way = way_any_free ? free_way : swap_way_reg;
  wire walk_ahead;
  wire move = move_alive && (way_any_free || move_swap) && walk_ahead;
  wire move_drop = move && way_any_free && way_live[free_way];

  always @(posedge clk) begin
    if (!rst_n) swap_way_reg <= {WAY_W{1'b0}};
    else if (rd_move_reg) swap_way_reg <= swap_way_reg + 1'b1;
  end

  // SWEEP
  // The sweep posts its invalidation in the cycle after its read, and only
  // while no op sits between its own read result and its write. Every op's
  // write is then either already merged into the sweep's view or ordered after
  // the invalidation, so the sweep never removes an entry that was refreshed.
  reg [WAY_W-1:0] stale_way;
  reg [STASH_W-1:0] sweep_index_reg;
  integer stale_index;

  always @(*) begin
    stale_way = {WAY_W{1'b0}};
    for (stale_index = WAYS - 1; stale_index >= 0; stale_index = stale_index - 1) begin
      if (way_stale[stale_index]) stale_way = stale_index[WAY_W-1:0];
    end
  end

  wire sweep_open = !sweep_hold && (buf_count_reg <= BACKGROUND_LIMIT);
  wire sweep_kill = rd_sweep_reg && (|way_stale) && sweep_open;
  wire sweep_step = rd_sweep_reg && !(|way_stale);
  wire stash_sweep = !init_busy_reg && !sweep_hold && !rd_move_reg && !sweep_kill;
  wire stash_kill = stash_sweep && stash_stale[sweep_index_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_row_reg   <= {ROW_W{1'b0}};
      sweep_index_reg <= {STASH_W{1'b0}};
    end else begin
      if (sweep_step) sweep_row_reg <= sweep_row_reg + 1'b1;
      if (stash_sweep) sweep_index_reg <= sweep_index_reg + 1'b1;
    end
  end

  // SWEEP WAIT
  // Once the sweep has waited SWEEP_WAIT cycles for its row, relocation and
  // the walk give way until the row is done, so only lookups and the drain of
  // their writes can hold it back further.
  localparam WAIT_W = $clog2(SWEEP_WAIT + 1);
  reg [WAIT_W-1:0] sweep_wait_reg;

  assign sweep_due = sweep_wait_reg == SWEEP_WAIT[WAIT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || init_busy_reg || sweep_step) sweep_wait_reg <= {WAIT_W{1'b0}};
    else if (!sweep_due) sweep_wait_reg <= sweep_wait_reg + 1'b1;
  end

  assign live_drop = move_drop || sweep_kill || stash_kill;

  // WALK MARKS
  // An entry learned during a walk carries a mark (set bit and walk parity),
  // and the walk leaves out entries marked with its own parity. The parity
  // aliases two walks later, so a write keeps a mark only while it names the
  // latest walk, a walk start clears the stash marks, and the walk clears the
  // previous walk's marks in a row before it takes the row.
  localparam M_SET = MARK_AT + 1;
  localparam M_PARITY = MARK_AT;

  wire                 walk_begin_now = (WALK != 0) && !walk_busy_reg && walk_start;
  wire    [ STASH-1:0] stash_set;  // stash mark still valid
  wire    [DATA_W-1:0] wr_data_kept;
  wire    [DATA_W-1:0] move_data_kept;
  wire    [DATA_W-1:0] swap_data_kept;
  wire    [  WAYS-1:0] walk_skip;  // learned during this walk
  wire    [  WAYS-1:0] walk_old;  // mark of the previous walk
  wire    [ STASH-1:0] walk_stash_skip;
  reg     [ WAY_W-1:0] old_way;
  integer              old_index;

  function [DATA_W-1:0] mark_kept;
    input [DATA_W-1:0] data;
    input parity;
    begin
      mark_kept = data;
      if (data[M_PARITY] != parity) mark_kept[M_SET] = 1'b0;
    end
  endfunction

  generate
    if (WALK != 0) begin : g_mark
      reg             parity_reg;
      reg [STASH-1:0] stash_set_reg;

      always @(posedge clk) begin
        if (!rst_n) parity_reg <= 1'b0;
        else if (walk_begin_now) parity_reg <= !parity_reg;
      end

      always @(posedge clk) begin
        if (!rst_n || walk_begin_now) begin
          stash_set_reg <= {STASH{1'b0}};
        end else begin
          if (wr_valid && wr_stash) stash_set_reg[wr_index] <= 1'b1;
          if (move && !way_any_free) stash_set_reg[move_index_reg] <= 1'b1;
        end
      end

      assign stash_set = stash_set_reg;
      assign wr_data_kept = mark_kept(wr_data, parity_reg);
      assign move_data_kept = mark_kept(stash_data[move_index_reg*DATA_W+:DATA_W], parity_reg);
      assign swap_data_kept = mark_kept(merged[swap_way_reg][DATA_W-1:0], parity_reg);
      assign walk_mark = {walk_busy_reg, parity_reg};

      for (w = 0; w < WAYS; w = w + 1) begin : g_way_mark
        wire marked = merged[w][M_SET];
        wire same = merged[w][M_PARITY] == parity_reg;
        assign walk_skip[w] = marked && same;
        assign walk_old[w]  = way_live[w] && marked && !same;
      end

      for (s = 0; s < STASH; s = s + 1) begin : g_stash_mark
        assign walk_stash_skip[s] = stash_data[s*DATA_W+M_SET] &&
            (stash_data[s*DATA_W+M_PARITY] == parity_reg);
      end
    end else begin : g_no_mark
      assign stash_set = {STASH{1'b0}};
      assign wr_data_kept = wr_data;
      assign move_data_kept = stash_data[move_index_reg*DATA_W+:DATA_W];
      assign swap_data_kept = merged[swap_way_reg][DATA_W-1:0];
      assign walk_mark = 2'b00;
      assign walk_skip = {WAYS{1'b0}};
      assign walk_old = {WAYS{1'b0}};
      assign walk_stash_skip = {STASH{1'b0}};
    end
  endgenerate

  always @(*) begin
    old_way = {WAY_W{1'b0}};
    for (old_index = WAYS - 1; old_index >= 0; old_index = old_index - 1) begin
      if (walk_old[old_index]) old_way = old_index[WAY_W-1:0];
    end
  end

  // An op write takes the post in the same cycle, and the walk reads the row
  // again either way.
  wire walk_clear = rd_walk_reg && (|walk_old) && !(wr_valid && !wr_stash) &&
      (buf_count_reg <= BACKGROUND_LIMIT);
  reg [ENTRY_W-1:0] walk_clear_entry;

  always @(*) begin
    walk_clear_entry = merged[old_way];
    walk_clear_entry[M_SET] = 1'b0;
  end

  assign walk_begin = walk_begin_now;

  // POSTED WAY WRITES
  always @(*) begin
    post_valid = 1'b0;
    post_way   = wr_way;
    post_row   = wr_row;
    post_entry = {wr_live, wr_mac, wr_data_kept};
    if (wr_valid && !wr_stash) begin
      post_valid = 1'b1;
    end else if (move) begin
      post_valid = 1'b1;
      post_way   = move_way;
      post_row   = rd_row_reg[move_way];
      post_entry = {1'b1, stash_macs[move_index_reg*48+:48], move_data_kept};
    end else if (sweep_kill) begin
      post_valid = 1'b1;
      post_way   = stale_way;
      post_row   = rd_row_reg[stale_way];
      post_entry = {ENTRY_W{1'b0}};
    end else if (walk_clear) begin
      post_valid = 1'b1;
      post_way   = old_way;
      post_row   = rd_row_reg[old_way];
      post_entry = walk_clear_entry;
    end
  end

  // WALK
  // A walk reads the rows in turn and hands over the entries of each row that
  // are live, fresh, not pinned and not learned during the walk, then those of
  // the stash. A row that still holds a mark of the previous walk is read again
  // until the clears are through. While the walk runs, a relocation may only
  // write a row the walk has not reached. An entry moved into a row already
  // passed, or swapped out of one into the stash, would be handed over twice or
  // not at all.
  reg                   walk_stash_reg;  // rows done, stash next
  reg                   walk_last_reg;  // stash taken, done when the hold empties
  reg                   walk_done_reg;
  reg     [  STASH-1:0] walk_hold_reg;
  reg     [  STASH-1:0] walk_first;
  reg     [STASH_W-1:0] walk_index;
  integer               hold_index;

  assign walk_want  = walk_busy_reg && !walk_stash_reg && !(|walk_hold_reg) && !rd_walk_reg;
  assign walk_ahead = !walk_busy_reg || (!walk_stash_reg && (rd_row_reg[move_way] > walk_row_reg));

  always @(*) begin
    walk_index = {STASH_W{1'b0}};
    for (hold_index = STASH - 1; hold_index >= 0; hold_index = hold_index - 1) begin
      if (walk_hold_reg[hold_index]) walk_index = hold_index[STASH_W-1:0];
    end
    walk_first = {STASH{1'b0}};
    walk_first[walk_index] = |walk_hold_reg;
  end

  wire walk_row_take = rd_walk_reg && !(|walk_old);
  wire walk_take = walk_stash_reg && !walk_last_reg && !(|walk_hold_reg);
  wire walk_end = walk_last_reg && !(|walk_hold_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg  <= 1'b0;
      walk_stash_reg <= 1'b0;
      walk_last_reg  <= 1'b0;
      walk_done_reg  <= 1'b0;
      walk_row_reg   <= {ROW_W{1'b0}};
      walk_hold_reg  <= {STASH{1'b0}};
    end else begin
      walk_done_reg <= walk_busy_reg && walk_end;
      if (!walk_busy_reg) begin
        walk_busy_reg  <= walk_begin_now;
        walk_stash_reg <= 1'b0;
        walk_last_reg  <= 1'b0;
        walk_row_reg   <= {ROW_W{1'b0}};
      end else if (walk_end) begin
        walk_busy_reg <= 1'b0;
      end
      if (walk_valid && walk_ready) walk_hold_reg <= walk_hold_reg & ~walk_first;
      if (walk_row_take) begin
        walk_hold_reg <= {{(STASH - WAYS) {1'b0}}, way_live & way_fresh & ~way_keep & ~walk_skip};
        walk_row_reg  <= walk_row_reg + 1'b1;
        if (walk_row_reg == LAST_ROW) walk_stash_reg <= 1'b1;
      end
      if (walk_take) begin
        walk_hold_reg <= stash_live_reg & stash_fresh & ~stash_keep & ~walk_stash_skip;
        walk_last_reg <= 1'b1;
      end
    end
  end

  // WALK HOLD
  // The hold loads once per row and once for the stash, so its MACs sit behind
  // clock gates, one for the way entries and one for the rest.
  generate
    if (WALK != 0) begin : g_hold
      wire                          way_clk;
      wire                          rest_clk;
      reg     [        WAYS*48-1:0] way_macs_reg;
      reg     [(STASH-WAYS)*48-1:0] rest_macs_reg;
      wire    [       STASH*48-1:0] hold_macs = {rest_macs_reg, way_macs_reg};
      integer                       k;

      crs_clock_gate u_way_gate (
          .clk      (clk),
          .enable   (walk_row_take || walk_take),
          .gated_clk(way_clk)
      );

      crs_clock_gate u_rest_gate (
          .clk      (clk),
          .enable   (walk_take),
          .gated_clk(rest_clk)
      );

      always @(posedge way_clk) begin
        for (k = 0; k < WAYS; k = k + 1) begin
          way_macs_reg[k*48+:48] <= walk_take ? stash_macs[k*48+:48] : merged[k][DATA_W+:48];
        end
      end

      always @(posedge rest_clk) begin
        rest_macs_reg <= stash_macs[STASH*48-1:WAYS*48];
      end

      assign walk_mac = hold_macs[walk_index*48+:48];
    end else begin : g_no_hold
      assign walk_mac = 48'd0;
    end
  endgenerate

  assign walk_valid = |walk_hold_reg;
  assign walk_done  = walk_done_reg;

  // STASH WRITES
  always @(posedge clk) begin
    if (!rst_n) begin
      stash_live_reg <= {STASH{1'b0}};
    end else begin
      if (wr_valid && wr_stash) stash_live_reg[wr_index] <= wr_live;
      if (move) stash_live_reg[move_index_reg] <= !way_any_free;
      if (stash_kill) stash_live_reg[sweep_index_reg] <= 1'b0;
    end
  end

  // STASH ROWS
  // A stash entry loads rarely, so its MAC and data sit behind a clock gate of
  // their own and take the new value with no hold mux. A swap wins over an op
  // write to the same entry.
  wire stash_op_write = wr_valid && wr_stash;
  wire stash_swap = move && !way_any_free;

  generate
    for (s = 0; s < STASH; s = s + 1) begin : g_stash_row
      wire              op_load = stash_op_write && (wr_index == s);
      wire              swap_load = stash_swap && (move_index_reg == s);
      wire              row_clk;
      reg  [      47:0] mac_reg;
      reg  [DATA_W-1:0] data_reg;
      reg  [DATA_W-1:0] row_data;

      crs_clock_gate u_gate (
          .clk      (clk),
          .enable   (op_load || swap_load),
          .gated_clk(row_clk)
      );

      always @(posedge row_clk) begin
        mac_reg  <= swap_load ? merged[swap_way_reg][DATA_W+:48] : wr_mac;
        data_reg <= swap_load ? swap_data_kept : wr_data_kept;
      end

      always @(*) begin
        row_data = data_reg;
        if (WALK != 0) row_data[M_SET] = data_reg[M_SET] && stash_set[s];
      end

      assign stash_macs[s*48+:48] = mac_reg;
      assign stash_data[s*DATA_W+:DATA_W] = row_data;
    end
  endgenerate

endmodule
