// Window update, pending records and responses of the history table.
`include "crs_defs.vh"

module crs_history_modify #(
    parameter WAYS = `CRS_WAYS,
    parameter ROW_W = 8,
    parameter MAP_LOG = 6,
    parameter ENTRY_W = 273,
    parameter F_VALID = 0,
    parameter F_MAC = 1,
    parameter F_BASE = 49,
    parameter F_MAP = 65,
    parameter F_AGE = 257,
    parameter AGE_W = 17,
    parameter WAY_W = 2,
    parameter STASH_W = 3
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  tick,
    input wire [     AGE_W-1:0] now,
    input wire [     AGE_W-1:0] now_ahead,
    input wire [`CRS_DIR_W-1:0] req_dirs,

    input wire [           15:0] s2_seq,
    input wire [`CRS_HOPK_W-1:0] s3_kind,
    input wire                   s3_read,
    input wire                   s3_port,
    input wire [           47:0] s3_mac,
    input wire [           15:0] s3_seq,
    input wire [ WAYS*ROW_W-1:0] s3_rows,
    input wire                   s4_valid,
    input wire                   move_now,  // relocation in stage 4
    input wire [`CRS_HOPK_W-1:0] s4_kind,
    input wire                   s4_port,
    input wire [           47:0] s4_mac,
    input wire [           15:0] s4_seq,

    input wire [WAYS*ENTRY_W-1:0] slot_entries,
    input wire [       WAY_W-1:0] pick_way,
    input wire                    pick_hit,
    input wire                    pick_evict,
    input wire [       AGE_W-1:0] oldest_key,

    input  wire               stash_hit,
    input  wire [STASH_W-1:0] stash_hit_index,
    input  wire [ENTRY_W-1:0] stash_hit_entry,
    input  wire [  AGE_W-1:0] stash_hit_elapsed,
    input  wire [STASH_W-1:0] stash_put_index,
    input  wire               stash_put_live,
    output reg                stash_write,
    output reg                stash_write_valid,
    output reg  [STASH_W-1:0] stash_write_index,
    output reg  [ENTRY_W-1:0] stash_write_entry,

    output wire               way_write,
    output wire [  WAY_W-1:0] write_way,
    output wire [  ROW_W-1:0] write_row,
    output reg  [ENTRY_W-1:0] entry_next,
    output wire [  AGE_W-1:0] write_elapsed,

    output wire                  rsp_valid,
    output wire [`CRS_DIR_W-1:0] rsp_dup,
    output wire                  rsp_behind,
    output wire                  ev_behind,
    output wire                  ev_stash_ovf,
    output wire                  ev_twin_loss
);

  localparam MAC_W = 48;
  localparam SEQ_W = 16;
  localparam MAP_W = 1 << MAP_LOG;
  localparam TOP = MAP_W - 1;
  localparam DIR_W = `CRS_DIR_W;
  localparam STAMP_W = `CRS_STAMP_W;

  // STAGE 2 RELOCATION AGE
  reg [STAMP_W-1:0] s3_move_elapsed_reg;

  always @(posedge clk) begin
    s3_move_elapsed_reg <= now_ahead[STAMP_W-1:0] - s2_seq;
  end

  // PENDING RECORDS, ONE PER RING PORT
  reg [1:0] rec_valid_reg;
  reg [1:0] rec_held_reg;  // held in the record only, entry untouched
  reg [MAC_W-1:0] rec_mac_reg[0:1];
  reg [SEQ_W-1:0] rec_seq_reg[0:1];
  reg [DIR_W-1:0] rec_dirs_reg[0:1];
  reg [DIR_W-1:0] rec_twin_reg[0:1];  // directions a twin was refused for

  // Records change only at the end of stage 4, and no op is in stage 4 while
  // this one is in stage 3, so the compare can be made a cycle early.
  wire own_match = rec_valid_reg[s3_port] && (rec_mac_reg[s3_port] == s3_mac) &&
      (rec_seq_reg[s3_port] == s3_seq);
  wire other_match = rec_valid_reg[!s3_port] && (rec_mac_reg[!s3_port] == s3_mac) &&
      (rec_seq_reg[!s3_port] == s3_seq);

  // A relocation moves its entry into a free or stale candidate. With all
  // four live it displaces the oldest, but only one older than the entry it
  // moves, so the stash keeps the oldest entries and no two entries can keep
  // trading places.
  wire s3_move = (s3_kind == `CRS_HOPK_NONE) && !s3_read;
  wire move_older = oldest_key > {1'b0, s3_move_elapsed_reg};
  wire move_fits = !pick_hit && stash_hit && (!pick_evict || move_older);
  wire [ENTRY_W-1:0] pick_entry = slot_entries[pick_way*ENTRY_W+:ENTRY_W];

  reg s4_hit_reg;
  reg s4_move_reg;  // relocation has a slot for its entry
  reg s4_in_stash_reg;
  reg s4_evict_reg;
  reg s4_put_live_reg;
  reg s4_own_reg;
  reg s4_other_reg;
  reg [WAY_W-1:0] s4_way_reg;
  reg [ROW_W-1:0] s4_row_reg;
  reg [STASH_W-1:0] s4_stash_index_reg;  // entry found, or place for the victim
  reg [ENTRY_W-1:0] s4_entry_reg;
  reg [AGE_W-1:0] s4_now_reg;  // the op's time
  reg [AGE_W-1:0] s4_move_elapsed_reg;  // age of the stash entry found, at stage 4

  always @(posedge clk) begin
    s4_hit_reg <= pick_hit || stash_hit;
    s4_in_stash_reg <= !pick_hit && stash_hit;
    s4_move_reg <= s3_move && move_fits;
    s4_evict_reg <= pick_evict;
    s4_put_live_reg <= stash_put_live;
    s4_own_reg <= own_match;
    s4_other_reg <= other_match;
    s4_way_reg <= pick_way;
    s4_row_reg <= s3_rows[pick_way*ROW_W+:ROW_W];
    s4_stash_index_reg <= (!pick_hit && stash_hit) ? stash_hit_index : stash_put_index;
    s4_entry_reg <= (!pick_hit && stash_hit && !s3_move) ? stash_hit_entry : pick_entry;
    s4_now_reg <= now;
    s4_move_elapsed_reg <= stash_hit_elapsed + {{(AGE_W - 1) {1'b0}}, tick};
  end

  assign write_way = s4_way_reg;
  assign write_row = s4_row_reg;

  // STAGE 4 WINDOW
  wire [SEQ_W-1:0] entry_base = s4_entry_reg[F_BASE+:SEQ_W];
  wire [SEQ_W-1:0] distance = s4_seq - entry_base;
  wire [SEQ_W-1:0] slide = distance - TOP[SEQ_W-1:0];
  wire [SEQ_W-1:0] top_base = s4_seq - TOP[SEQ_W-1:0];
  wire             behind = s4_hit_reg && distance[SEQ_W-1];
  wire             in_window = s4_hit_reg && (distance[SEQ_W-1:MAP_LOG] == 0);
  wire [MAP_W-1:0] position = {{(MAP_W - 1) {1'b0}}, 1'b1} << distance[MAP_LOG-1:0];

  reg  [DIR_W-1:0] seen;
  reg  [MAP_W-1:0] map_now                                                          [0:DIR_W-1];
  reg  [MAP_W-1:0] map_slid                                                         [0:DIR_W-1];

  always @(*) begin : b_window
    integer k;
    for (k = 0; k < DIR_W; k = k + 1) begin
      map_now[k] = s4_entry_reg[F_MAP+k*MAP_W+:MAP_W];
      seen[k] = map_now[k][distance[MAP_LOG-1:0]];
      map_slid[k] = (slide[SEQ_W-1:MAP_LOG] != 0) ? {MAP_W{1'b0}} : map_now[k] >> slide[MAP_LOG-1:0];
    end
  end

  // STAGE 4 MODIFY
  wire             port = s4_port;
  wire             test = s4_valid && (s4_kind == `CRS_HOPK_TEST);
  wire             commit = s4_valid && (s4_kind == `CRS_HOPK_COMMIT);
  wire             clear = s4_valid && (s4_kind == `CRS_HOPK_CLEAR);
  wire             move = move_now && s4_move_reg && stash_hit;
  wire [DIR_W-1:0] own_dirs = rec_dirs_reg[port];
  wire [DIR_W-1:0] other_dirs = rec_dirs_reg[!port];

  reg  [DIR_W-1:0] dup;
  reg  [DIR_W-1:0] set_dirs;  // bits to set at the sequence
  reg  [DIR_W-1:0] drop_dirs;  // pending bits to clear
  reg              place;  // commit of a held frame, slide or allocate
  reg              write;
  reg              stamped;  // entry_next takes the op's time
  reg              twin_loss;

  always @(*) begin : b_modify
    integer k;
    k   = 0;
    dup = {DIR_W{behind}};
    if (in_window) dup = dup | seen;
    if (s4_other_reg) dup = dup | other_dirs;

    set_dirs = {DIR_W{1'b0}};
    drop_dirs = {DIR_W{1'b0}};
    place = 1'b0;
    twin_loss = 1'b0;
    if (test) begin
      if (in_window) set_dirs = req_dirs & ~dup;
    end else if (commit && s4_own_reg) begin
      // req_dirs of a commit names the directions refused at admission
      if (rec_held_reg[port]) begin
        set_dirs = own_dirs & ~req_dirs;
        place = 1'b1;
      end else begin
        drop_dirs = own_dirs & req_dirs;
      end
      twin_loss = |(rec_twin_reg[port] & req_dirs);
    end else if (clear && s4_own_reg) begin
      if (!rec_held_reg[port]) drop_dirs = own_dirs;
      twin_loss = |rec_twin_reg[port];
    end

    entry_next = s4_entry_reg;
    write = 1'b0;
    stamped = 1'b0;
    if (move) begin
      entry_next = stash_hit_entry;
    end else if (place && !s4_hit_reg) begin
      entry_next[F_VALID] = 1'b1;
      entry_next[F_MAC+:MAC_W] = s4_mac;
      entry_next[F_BASE+:SEQ_W] = top_base;
      entry_next[F_AGE+:AGE_W] = s4_now_reg;
      for (k = 0; k < DIR_W; k = k + 1) begin
        entry_next[F_MAP+k*MAP_W+:MAP_W] = {set_dirs[k], {(MAP_W - 1) {1'b0}}};
      end
      write   = 1'b1;
      stamped = 1'b1;
    end else if (place && s4_hit_reg && !in_window && !behind) begin
      entry_next[F_BASE+:SEQ_W] = top_base;
      entry_next[F_AGE+:AGE_W]  = s4_now_reg;
      for (k = 0; k < DIR_W; k = k + 1) begin
        entry_next[F_MAP+k*MAP_W+:MAP_W] = map_slid[k] | {set_dirs[k], {(MAP_W - 1) {1'b0}}};
      end
      write   = 1'b1;
      stamped = 1'b1;
    end else if (in_window) begin
      if (test || commit) begin
        entry_next[F_AGE+:AGE_W] = s4_now_reg;
        stamped = 1'b1;
      end
      for (k = 0; k < DIR_W; k = k + 1) begin
        entry_next[F_MAP+k*MAP_W+:MAP_W] = (map_now[k] | ({MAP_W{set_dirs[k]}} & position)) &
            ~({MAP_W{drop_dirs[k]}} & position);
      end
      write = |(set_dirs | drop_dirs);
    end
  end

  // Ages of the written entry against the tick count of the next cycle,
  // computed for each source of its stamp side by side
  wire [AGE_W-1:0] stamp_elapsed = now_ahead - s4_now_reg;
  wire [AGE_W-1:0] kept_elapsed = now_ahead - s4_entry_reg[F_AGE+:AGE_W];
  wire [AGE_W-1:0] moved_elapsed = s4_move_elapsed_reg + {{(AGE_W - 1) {1'b0}}, tick};

  assign write_elapsed = move ? moved_elapsed : stamped ? stamp_elapsed : kept_elapsed;

  // An entry found in the stash is updated there. A new entry that takes a
  // live slot pushes the old one into the stash with its window intact, and
  // a relocation swaps its entry with the slot it takes.
  wire evict = write && !s4_hit_reg && s4_evict_reg;

  assign way_write = (write && !s4_in_stash_reg) || move;

  always @(*) begin
    stash_write       = (write && s4_in_stash_reg) || evict || move;
    stash_write_valid = !move || s4_evict_reg;
    stash_write_index = s4_stash_index_reg;
    stash_write_entry = (s4_in_stash_reg && !move) ? entry_next : s4_entry_reg;
  end

  // RECORD UPDATE
  // A frame that wants nothing or is behind leaves no record, so its end op
  // finds none and changes nothing.
  wire record_opens = (req_dirs != {DIR_W{1'b0}}) && !behind;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 2'b00;
      rec_held_reg <= 2'b00;
      rec_dirs_reg[0] <= {DIR_W{1'b0}};
      rec_dirs_reg[1] <= {DIR_W{1'b0}};
      rec_twin_reg[0] <= {DIR_W{1'b0}};
      rec_twin_reg[1] <= {DIR_W{1'b0}};
    end else if (test) begin
      rec_valid_reg[port] <= record_opens;
      rec_held_reg[port]  <= !in_window;
      rec_mac_reg[port]   <= s4_mac;
      rec_seq_reg[port]   <= s4_seq;
      rec_dirs_reg[port]  <= req_dirs & ~dup;
      rec_twin_reg[port]  <= {DIR_W{1'b0}};
      if (record_opens && s4_other_reg) begin
        rec_twin_reg[!port] <= rec_twin_reg[!port] | (req_dirs & other_dirs);
      end
    end else if (commit || clear) begin
      rec_valid_reg[port] <= 1'b0;
    end
  end

  // STAGE 5 RESPONSE
  reg             rsp_valid_reg;
  reg [DIR_W-1:0] rsp_dup_reg;
  reg             rsp_behind_reg;
  reg             ev_behind_reg;
  reg             ev_stash_ovf_reg;
  reg             ev_twin_loss_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg    <= 1'b0;
      rsp_dup_reg      <= {DIR_W{1'b0}};
      rsp_behind_reg   <= 1'b0;
      ev_behind_reg    <= 1'b0;
      ev_stash_ovf_reg <= 1'b0;
      ev_twin_loss_reg <= 1'b0;
    end else begin
      rsp_valid_reg    <= test;
      rsp_dup_reg      <= test ? dup : {DIR_W{1'b0}};
      rsp_behind_reg   <= test && behind;
      ev_behind_reg    <= test && behind && (req_dirs != 0);
      ev_stash_ovf_reg <= evict && s4_put_live_reg;
      ev_twin_loss_reg <= twin_loss;
    end
  end

  assign rsp_valid    = rsp_valid_reg;
  assign rsp_dup      = rsp_dup_reg;
  assign rsp_behind   = rsp_behind_reg;
  assign ev_behind    = ev_behind_reg;
  assign ev_stash_ovf = ev_stash_ovf_reg;
  assign ev_twin_loss = ev_twin_loss_reg;

endmodule
