// Sequence history table for HSR duplicate discard.
`include "crs_defs.vh"

module crs_history #(
    parameter WAYS = `CRS_WAYS,  // 2 or 4
    parameter ROWS = 256,
    parameter ROW_W = 8,
    parameter STASH = 8,
    parameter MAP_LOG = 6  // window of 64 sequences, smaller only for the formal proof
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tick,
    input  wire [15:0] cfg_hist_forget,
    output wire        init_done,

    input wire req_valid,
    input wire [`CRS_HOPK_W-1:0] req_kind,
    /* verilator lint_off UNUSEDSIGNAL */  // only ring ports use the table
    input wire [`CRS_PORT_W-1:0] req_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [47:0] req_mac,
    input wire [15:0] req_seq,
    input wire [`CRS_DIR_W-1:0] req_dirs,
    input wire req_read,  // with kind NONE, read req_slot for the table window
    input wire [`CRS_TBL_SLOT_W-1:0] req_slot,

    output wire                  rsp_valid,
    output wire [`CRS_DIR_W-1:0] rsp_dup,
    output wire                  rsp_behind,

    output wire ev_behind,
    output wire ev_stash_ovf,
    output wire ev_twin_loss,

    output wire [`CRS_STASH_FILL_W-1:0] stash_fill,

    output reg                               read_valid,
    output reg                               read_live,
    output reg [                       47:0] read_mac,
    output reg [                       15:0] read_base,
    output reg [           `CRS_STAMP_W-1:0] read_age,
    output reg [`CRS_DIR_W*(1<<MAP_LOG)-1:0] read_maps    // forward, interlink, host
);

  localparam WAY_W = $clog2(WAYS);
  localparam MAC_W = 48;
  localparam SEQ_W = 16;
  localparam MAP_W = 1 << MAP_LOG;
  localparam TOP = MAP_W - 1;
  localparam DIR_W = `CRS_DIR_W;
  localparam STAMP_W = `CRS_STAMP_W;
  localparam AGE_W = STAMP_W + 1;  // one bit over the stamp, so an age cannot wrap before a sweep
  localparam integer ROW_LAST = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = ROW_LAST[ROW_W-1:0];

  // ENTRY FIELDS
  localparam F_VALID = 0;
  localparam F_MAC = F_VALID + 1;
  localparam F_BASE = F_MAC + MAC_W;
  localparam F_MAP = F_BASE + SEQ_W;
  localparam F_AGE = F_MAP + DIR_W * MAP_W;
  localparam ENTRY_W = F_AGE + AGE_W;

  localparam STASH_W = (STASH > 1) ? $clog2(STASH) : 1;

  genvar way;

  // TICK STAMP
  // An op takes its time in stage 3. Stage 2 measures ages against now_ahead,
  // which is the tick count stage 3 will see.
  reg  [AGE_W-1:0] now_reg;
  wire [AGE_W-1:0] now_ahead = tick ? now_reg + 1'b1 : now_reg;
  wire [AGE_W-1:0] forget = {1'b0, cfg_hist_forget};

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {AGE_W{1'b0}};
    end else begin
      now_reg <= now_ahead;
    end
  end

  // INIT WALK
  reg             init_busy_reg;
  reg [ROW_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_row_reg  <= {ROW_W{1'b0}};
    end else if (init_busy_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_reg;

  // STAGE 0 HASH
  // A request of kind NONE relocates the stash entry the stash offers, and
  // carries the low bits of that entry's age stamp in the sequence field. With
  // req_read set it reads one slot instead and changes nothing.
  localparam SLOT_W = `CRS_TBL_SLOT_W;
  localparam integer STASH_SLOT = (WAYS * ROWS) / STASH;

  // Relocation gives way once the sweep has waited SWEEP_WAIT cycles for its
  // row, because relocations in every idle slot would starve it for good.
  localparam SWEEP_WAIT = 16;
  localparam WAIT_W = $clog2(SWEEP_WAIT + 1);

  reg [WAIT_W-1:0] sweep_wait_reg;
  wire sweep_due = sweep_wait_reg == SWEEP_WAIT[WAIT_W-1:0];

  wire move_valid;
  wire [MAC_W-1:0] move_mac;
  wire [STAMP_W-1:0] move_age;
  wire side = req_valid && !init_busy_reg && (req_kind == `CRS_HOPK_NONE);
  wire relocate = side && !req_read && move_valid && !sweep_due;
  wire read_slot = side && req_read;
  wire issue = relocate || read_slot || (req_valid && !init_busy_reg && (req_kind != `CRS_HOPK_NONE));
  wire [MAC_W-1:0] issue_mac = relocate ? move_mac : req_mac;
  wire [WAYS*ROW_W-1:0] hash_rows;
  wire [WAYS*ROW_W-1:0] issue_rows = read_slot ? {WAYS{req_slot[ROW_W-1:0]}} : hash_rows;
  wire slot_in_ways = (req_slot >> (ROW_W + WAY_W)) == 0;
  wire slot_in_stash = (req_slot >> STASH_W) == STASH_SLOT[SLOT_W-1:0];

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_hash
      crs_hash_mac #(
          .ROW_W(ROW_W),
          .WAY  (way)
      ) u_hash (
          .mac(issue_mac),
          .row(hash_rows[way*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // REQUEST PIPELINE
  reg                   s1_valid_reg;
  reg                   s2_valid_reg;
  reg                   s3_valid_reg;
  reg                   s4_valid_reg;
  reg [`CRS_HOPK_W-1:0] s1_kind_reg;
  reg [`CRS_HOPK_W-1:0] s2_kind_reg;
  reg [`CRS_HOPK_W-1:0] s3_kind_reg;
  reg [`CRS_HOPK_W-1:0] s4_kind_reg;
  reg                   s1_port_reg;  // ring port, A or B
  reg                   s2_port_reg;
  reg                   s3_port_reg;
  reg                   s4_port_reg;
  reg [      MAC_W-1:0] s1_mac_reg;
  reg [      MAC_W-1:0] s2_mac_reg;
  reg [      MAC_W-1:0] s3_mac_reg;
  reg [      MAC_W-1:0] s4_mac_reg;
  reg [      SEQ_W-1:0] s1_seq_reg;
  reg [      SEQ_W-1:0] s2_seq_reg;
  reg [      SEQ_W-1:0] s3_seq_reg;
  reg [      SEQ_W-1:0] s4_seq_reg;
  reg [ WAYS*ROW_W-1:0] s1_rows_reg;
  reg [ WAYS*ROW_W-1:0] s2_rows_reg;
  reg [ WAYS*ROW_W-1:0] s3_rows_reg;
  reg                   s1_read_reg;  // slot read for the table window
  reg                   s2_read_reg;
  reg                   s3_read_reg;
  reg [      WAY_W+1:0] s1_place_reg;  // in ways, in stash, and the way
  reg [      WAY_W+1:0] s2_place_reg;
  reg [      WAY_W+1:0] s3_place_reg;
  reg [    STASH_W-1:0] s1_index_reg;
  reg [    STASH_W-1:0] s2_index_reg;
  reg [    STASH_W-1:0] s3_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s1_read_reg  <= 1'b0;
      s2_read_reg  <= 1'b0;
      s3_read_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s1_read_reg  <= read_slot;
      s2_read_reg  <= s1_read_reg;
      s3_read_reg  <= s2_read_reg;
    end
  end

  always @(posedge clk) begin
    s1_place_reg <= {slot_in_ways, slot_in_stash, req_slot[ROW_W+:WAY_W]};
    s1_index_reg <= req_slot[STASH_W-1:0];
    s2_place_reg <= s1_place_reg;
    s2_index_reg <= s1_index_reg;
    s3_place_reg <= s2_place_reg;
    s3_index_reg <= s2_index_reg;
  end

  always @(posedge clk) begin
    s1_kind_reg <= req_kind;
    s1_port_reg <= req_port[0];
    s1_mac_reg  <= issue_mac;
    s1_seq_reg  <= relocate ? move_age : req_seq;
    s1_rows_reg <= issue_rows;
    s2_kind_reg <= s1_kind_reg;
    s2_port_reg <= s1_port_reg;
    s2_mac_reg  <= s1_mac_reg;
    s2_seq_reg  <= s1_seq_reg;
    s2_rows_reg <= s1_rows_reg;
    s3_kind_reg <= s2_kind_reg;
    s3_port_reg <= s2_port_reg;
    s3_mac_reg  <= s2_mac_reg;
    s3_seq_reg  <= s2_seq_reg;
    s3_rows_reg <= s2_rows_reg;
    s4_kind_reg <= s3_kind_reg;
    s4_port_reg <= s3_port_reg;
    s4_mac_reg  <= s3_mac_reg;
    s4_seq_reg  <= s3_seq_reg;
  end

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

  // SWEEP SLOTS
  // The sweep reads only when no op needs the read data held, and writes only
  // when no op sits between its read and its bypass check, so it never hides
  // behind the bypass.
  localparam SWEEP_READ = 2'd0;
  localparam SWEEP_CHECK = 2'd1;
  localparam SWEEP_WRITE = 2'd2;

  reg [1:0] sweep_state_reg;
  reg [ROW_W-1:0] sweep_row_reg;
  reg [WAYS-1:0] sweep_kill_reg;  // stale ways still to invalidate
  reg [WAYS-1:0] sweep_cancel;
  wire                  ram_idle = !init_busy_reg && !s1_valid_reg && !s5_write_reg &&
      !(s6_write_reg && s6_defer_reg);
  wire sweep_read = (sweep_state_reg == SWEEP_READ) && ram_idle && !s2_valid_reg;
  wire sweep_slot = (sweep_state_reg == SWEEP_WRITE) && ram_idle && !s2_valid_reg && !s3_valid_reg;
  wire [WAYS-1:0] sweep_write = {WAYS{sweep_slot}} & sweep_kill_reg & ~sweep_cancel;

  // WAY RAMS
  reg [WAYS-1:0] ram_ce;
  reg [WAYS-1:0] ram_we;
  reg [WAYS*ROW_W-1:0] ram_addr;
  reg [WAYS*ENTRY_W-1:0] ram_wdata;
  wire [WAYS*ENTRY_W-1:0] ram_rdata;

  // Reads take priority, so a stage 5 write that meets the read of the op
  // four cycles younger lands one cycle later from stage 6. No read can
  // fall in that cycle, because ops issue at least two cycles apart.
  always @(*) begin : b_ram_port
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      ram_ce[w] = 1'b0;
      ram_we[w] = 1'b0;
      ram_addr[w*ROW_W+:ROW_W] = s1_rows_reg[w*ROW_W+:ROW_W];
      ram_wdata[w*ENTRY_W+:ENTRY_W] = s5_entry_reg;
      if (init_busy_reg) begin
        ram_ce[w] = 1'b1;
        ram_we[w] = 1'b1;
        ram_addr[w*ROW_W+:ROW_W] = init_row_reg;
        ram_wdata[w*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end else if (s1_valid_reg) begin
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
        ram_addr[w*ROW_W+:ROW_W] = sweep_row_reg;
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
      ram_match[w] = ram_rdata[w*ENTRY_W+F_MAC+:MAC_W] == s2_mac_reg;
      ram_elapsed[w*AGE_W+:AGE_W] = now_ahead - ram_rdata[w*ENTRY_W+F_AGE+:AGE_W];
      ram_stale[w] = ram_elapsed[w*AGE_W+:AGE_W] >= forget;
    end
  end

  reg [STAMP_W-1:0] s3_move_elapsed_reg;

  always @(posedge clk) begin
    s3_ram_match_reg    <= ram_match;
    s3_ram_stale_reg    <= ram_stale;
    s3_ram_elapsed_reg  <= ram_elapsed;
    s3_move_elapsed_reg <= now_ahead[STAMP_W-1:0] - s2_seq_reg;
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
  reg  [  WAY_W-1:0] pick_way;
  reg                pick_hit;
  reg                pick_evict;

  wire [  WAY_W-1:0] first_hit = first_way(slot_hit);
  wire [  WAY_W-1:0] first_free = first_way(slot_free);

  always @(*) begin : b_slot_pick
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      slot_row = s3_rows_reg[w*ROW_W+:ROW_W];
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

      slot_match = slot_flight[w] ? (slot_entry[w][F_MAC+:MAC_W] == s3_mac_reg) :
          s3_ram_match_reg[w];
      slot_stale = slot_flight[w] ? flight_stale : s3_ram_stale_reg[w];
      slot_key[w] = slot_flight[w] ? flight_elapsed : s3_ram_elapsed_reg[w*AGE_W+:AGE_W];
      slot_hit[w] = slot_entry[w][F_VALID] && slot_match && !slot_stale;
      slot_free[w] = !slot_entry[w][F_VALID] || slot_stale;
    end
  end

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

  // PENDING RECORDS, ONE PER RING PORT
  reg [1:0] rec_valid_reg;
  reg [1:0] rec_held_reg;  // held in the record only, entry untouched
  reg [MAC_W-1:0] rec_mac_reg[0:1];
  reg [SEQ_W-1:0] rec_seq_reg[0:1];
  reg [DIR_W-1:0] rec_dirs_reg[0:1];
  reg [DIR_W-1:0] rec_twin_reg[0:1];  // directions a twin was refused for

  // Records change only at the end of stage 4, and no op is in stage 4 while
  // this one is in stage 3, so the compare can be made a cycle early.
  wire own_match = rec_valid_reg[s3_port_reg] && (rec_mac_reg[s3_port_reg] == s3_mac_reg) &&
      (rec_seq_reg[s3_port_reg] == s3_seq_reg);
  wire other_match = rec_valid_reg[!s3_port_reg] && (rec_mac_reg[!s3_port_reg] == s3_mac_reg) &&
      (rec_seq_reg[!s3_port_reg] == s3_seq_reg);

  // STASH
  // The stash is in flops and changes only at the end of stage 4, so its
  // search in stage 3 is always current and needs no bypass. A relocation
  // borrows the search in stage 4, where no op can be in stage 3, to fetch
  // the entry it moves.
  wire move_now = s4_valid_reg && (s4_kind_reg == `CRS_HOPK_NONE);
  wire stash_hit;
  wire [STASH_W-1:0] stash_hit_index;
  wire [STASH_W:0] stash_live_count;
  wire [ENTRY_W-1:0] stash_hit_entry;
  wire [AGE_W-1:0] stash_hit_elapsed;
  wire [STASH_W-1:0] stash_put_index;
  wire stash_put_live;
  wire stash_peek_valid;
  wire [ENTRY_W-1:0] stash_peek_entry;
  reg stash_write;
  reg stash_write_valid;
  reg [STASH_W-1:0] stash_write_index;
  reg [ENTRY_W-1:0] stash_write_entry;

  crs_history_stash #(
      .STASH  (STASH),
      .ENTRY_W(ENTRY_W),
      .F_MAC  (F_MAC),
      .F_AGE  (F_AGE),
      .AGE_W  (AGE_W),
      .INDEX_W(STASH_W)
  ) u_stash (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick        (tick),
      .now         (now_reg),
      .forget      (forget),
      .find_mac    (move_now ? s4_mac_reg : s3_mac_reg),
      .find_hit    (stash_hit),
      .find_index  (stash_hit_index),
      .find_entry  (stash_hit_entry),
      .find_elapsed(stash_hit_elapsed),
      .put_index   (stash_put_index),
      .put_live    (stash_put_live),
      .move_valid  (move_valid),
      .move_mac    (move_mac),
      .move_age    (move_age),
      .claim       (relocate),
      .write       (stash_write),
      .write_valid (stash_write_valid),
      .write_index (stash_write_index),
      .write_entry (stash_write_entry),
      .live_count  (stash_live_count),
      .peek_index  (s3_index_reg),
      .peek_valid  (stash_peek_valid),
      .peek_entry  (stash_peek_entry)
  );

  assign stash_fill = stash_live_count;

  // A relocation moves its entry into a free or stale candidate. With all
  // four live it displaces the oldest, but only one older than the entry it
  // moves, so the stash keeps the oldest entries and no two entries can keep
  // trading places.
  wire               s3_move = (s3_kind_reg == `CRS_HOPK_NONE) && !s3_read_reg;
  wire               move_older = slot_key[pick_oldest] > {1'b0, s3_move_elapsed_reg};
  wire               move_fits = !pick_hit && stash_hit && (!pick_evict || move_older);

  reg                s4_hit_reg;
  reg                s4_move_reg;  // relocation has a slot for its entry
  reg                s4_in_stash_reg;
  reg                s4_evict_reg;
  reg                s4_put_live_reg;
  reg                s4_own_reg;
  reg                s4_other_reg;
  reg  [  WAY_W-1:0] s4_way_reg;
  reg  [  ROW_W-1:0] s4_row_reg;
  reg  [STASH_W-1:0] s4_stash_index_reg;  // entry found, or place for the victim
  reg  [ENTRY_W-1:0] s4_entry_reg;
  reg  [  AGE_W-1:0] s4_now_reg;  // the op's time
  reg  [  AGE_W-1:0] s4_move_elapsed_reg;  // age of the stash entry found, at stage 4

  always @(posedge clk) begin
    s4_hit_reg <= pick_hit || stash_hit;
    s4_in_stash_reg <= !pick_hit && stash_hit;
    s4_move_reg <= s3_move && move_fits;
    s4_evict_reg <= pick_evict;
    s4_put_live_reg <= stash_put_live;
    s4_own_reg <= own_match;
    s4_other_reg <= other_match;
    s4_way_reg <= pick_way;
    s4_row_reg <= s3_rows_reg[pick_way*ROW_W+:ROW_W];
    s4_stash_index_reg <= (!pick_hit && stash_hit) ? stash_hit_index : stash_put_index;
    s4_entry_reg <= (!pick_hit && stash_hit && !s3_move) ? stash_hit_entry : slot_entry[pick_way];
    s4_now_reg <= now_reg;
    s4_move_elapsed_reg <= stash_hit_elapsed + {{(AGE_W - 1) {1'b0}}, tick};
  end

  // STAGE 4 WINDOW
  wire [SEQ_W-1:0] entry_base = s4_entry_reg[F_BASE+:SEQ_W];
  wire [SEQ_W-1:0] distance = s4_seq_reg - entry_base;
  wire [SEQ_W-1:0] slide = distance - TOP[SEQ_W-1:0];
  wire [SEQ_W-1:0] top_base = s4_seq_reg - TOP[SEQ_W-1:0];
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
  wire               port = s4_port_reg;
  wire               test = s4_valid_reg && (s4_kind_reg == `CRS_HOPK_TEST);
  wire               commit = s4_valid_reg && (s4_kind_reg == `CRS_HOPK_COMMIT);
  wire               clear = s4_valid_reg && (s4_kind_reg == `CRS_HOPK_CLEAR);
  wire               move = move_now && s4_move_reg && stash_hit;
  wire [  DIR_W-1:0] own_dirs = rec_dirs_reg[port];
  wire [  DIR_W-1:0] other_dirs = rec_dirs_reg[!port];

  reg  [  DIR_W-1:0] dup;
  reg  [  DIR_W-1:0] set_dirs;  // bits to set at the sequence
  reg  [  DIR_W-1:0] drop_dirs;  // pending bits to clear
  reg                place;  // commit of a held frame, slide or allocate
  reg                write;
  reg                stamped;  // entry_next takes the op's time
  reg                twin_loss;
  reg  [ENTRY_W-1:0] entry_next;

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
      entry_next[F_MAC+:MAC_W] = s4_mac_reg;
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
  wire [AGE_W-1:0] write_elapsed = move ? moved_elapsed : stamped ? stamp_elapsed : kept_elapsed;

  // An entry found in the stash is updated there. A new entry that takes a
  // live slot pushes the old one into the stash with its window intact, and
  // a relocation swaps its entry with the slot it takes.
  wire evict = write && !s4_hit_reg && s4_evict_reg;
  wire way_write = (write && !s4_in_stash_reg) || move;

  always @(*) begin
    stash_write       = (write && s4_in_stash_reg) || evict || move;
    stash_write_valid = !move || s4_evict_reg;
    stash_write_index = s4_stash_index_reg;
    stash_write_entry = (s4_in_stash_reg && !move) ? entry_next : s4_entry_reg;
  end

  // AGING SWEEP
  // A slot written by an op after the sweep read it is left alone.
  reg [ WAYS-1:0] sweep_stale;
  reg [ROW_W-1:0] sweep_row_next;

  always @(*) begin : b_sweep
    integer w;
    sweep_row_next = (sweep_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : sweep_row_reg + 1'b1;
    for (w = 0; w < WAYS; w = w + 1) begin
      sweep_cancel[w] = way_write && (s4_way_reg == w[WAY_W-1:0]) && (s4_row_reg == sweep_row_reg);
      sweep_stale[w] = ram_rdata[w*ENTRY_W+F_VALID] &&
          ram_stale[w] &&
          !(s5_write_reg && (s5_way_reg == w[WAY_W-1:0]) && (s5_row_reg == sweep_row_reg)) &&
          !(s6_write_reg && (s6_way_reg == w[WAY_W-1:0]) && (s6_row_reg == sweep_row_reg)) &&
          !(s7_write_reg && (s7_way_reg == w[WAY_W-1:0]) && (s7_row_reg == sweep_row_reg));
    end
  end

  wire sweep_step = (sweep_state_reg == SWEEP_CHECK) ? !(|(sweep_stale & ~sweep_cancel)) :
      (sweep_state_reg == SWEEP_WRITE) && (sweep_slot || !(|(sweep_kill_reg & ~sweep_cancel)));

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_state_reg <= SWEEP_READ;
      sweep_row_reg   <= {ROW_W{1'b0}};
      sweep_kill_reg  <= {WAYS{1'b0}};
    end else begin
      case (sweep_state_reg)
        SWEEP_READ: begin
          if (sweep_read) sweep_state_reg <= SWEEP_CHECK;
        end
        SWEEP_CHECK: begin
          sweep_kill_reg  <= sweep_stale & ~sweep_cancel;
          sweep_state_reg <= sweep_step ? SWEEP_READ : SWEEP_WRITE;
        end
        default: begin
          sweep_kill_reg <= sweep_kill_reg & ~sweep_cancel;
          if (sweep_step) sweep_state_reg <= SWEEP_READ;
        end
      endcase
      if (sweep_step) sweep_row_reg <= sweep_row_next;
    end
  end

  // cycles the sweep has waited for its current row
  always @(posedge clk) begin
    if (!rst_n || init_busy_reg || sweep_step) begin
      sweep_wait_reg <= {WAIT_W{1'b0}};
    end else if (!sweep_due) begin
      sweep_wait_reg <= sweep_wait_reg + 1'b1;
    end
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
      rec_mac_reg[port]   <= s4_mac_reg;
      rec_seq_reg[port]   <= s4_seq_reg;
      rec_dirs_reg[port]  <= req_dirs & ~dup;
      rec_twin_reg[port]  <= {DIR_W{1'b0}};
      if (record_opens && s4_other_reg) begin
        rec_twin_reg[!port] <= rec_twin_reg[!port] | (req_dirs & other_dirs);
      end
    end else if (commit || clear) begin
      rec_valid_reg[port] <= 1'b0;
    end
  end

  // STAGE 5 RESPONSE AND WRITE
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
      s5_write_reg     <= 1'b0;
      s6_write_reg     <= 1'b0;
      s7_write_reg     <= 1'b0;
      s6_defer_reg     <= 1'b0;
    end else begin
      rsp_valid_reg    <= test;
      rsp_dup_reg      <= test ? dup : {DIR_W{1'b0}};
      rsp_behind_reg   <= test && behind;
      ev_behind_reg    <= test && behind && (req_dirs != 0);
      ev_stash_ovf_reg <= evict && s4_put_live_reg;
      ev_twin_loss_reg <= twin_loss;
      s5_write_reg     <= way_write;
      s6_write_reg     <= s5_write_reg;
      s7_write_reg     <= s6_write_reg;
      s6_defer_reg     <= s5_write_reg && s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_way_reg   <= s4_way_reg;
    s5_row_reg   <= s4_row_reg;
    s5_entry_reg <= entry_next;
    s6_way_reg   <= s5_way_reg;
    s6_row_reg   <= s5_row_reg;
    s6_entry_reg <= s5_entry_reg;
    s7_way_reg   <= s6_way_reg;
    s7_row_reg   <= s6_row_reg;
    s7_entry_reg <= s6_entry_reg;
  end

  always @(posedge clk) begin
    s5_elapsed_reg <= write_elapsed;
    s6_elapsed_reg <= s5_elapsed_reg + {{(AGE_W - 1) {1'b0}}, tick};
    s7_elapsed_reg <= s6_elapsed_reg + {{(AGE_W - 1) {1'b0}}, tick};
  end

  // SLOT READ
  // Stage 3 sees the RAM merged with every write in flight, and the stash as
  // it stands, so the read shows the slot between two ops, never inside one.
  reg [ENTRY_W-1:0] read_entry;
  reg               read_found;

  always @(*) begin
    read_entry = slot_entry[s3_place_reg[WAY_W-1:0]];
    read_found = s3_place_reg[WAY_W+1] && read_entry[F_VALID];
    if (s3_place_reg[WAY_W]) begin
      read_entry = stash_peek_entry;
      read_found = stash_peek_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) read_valid <= 1'b0;
    else read_valid <= s3_valid_reg && s3_read_reg;
  end

  always @(posedge clk) begin
    if (s3_valid_reg && s3_read_reg) begin
      read_live <= read_found;
      read_mac  <= read_found ? read_entry[F_MAC+:MAC_W] : {MAC_W{1'b0}};
      read_base <= read_found ? read_entry[F_BASE+:SEQ_W] : {SEQ_W{1'b0}};
      read_age  <= read_found ? now_reg[STAMP_W-1:0] - read_entry[F_AGE+:STAMP_W] : {STAMP_W{1'b0}};
      read_maps <= read_found ? read_entry[F_MAP+:DIR_W*MAP_W] : {DIR_W * MAP_W{1'b0}};
    end
  end

  assign rsp_valid    = rsp_valid_reg;
  assign rsp_dup      = rsp_dup_reg;
  assign rsp_behind   = rsp_behind_reg;
  assign ev_behind    = ev_behind_reg;
  assign ev_stash_ovf = ev_stash_ovf_reg;
  assign ev_twin_loss = ev_twin_loss_reg;

endmodule
