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

  wire sweep_due;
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

  // WAYS AND BYPASS
  wire                    way_write;
  wire [       WAY_W-1:0] write_way;
  wire [       ROW_W-1:0] write_row;
  wire [     ENTRY_W-1:0] entry_next;
  wire [       AGE_W-1:0] write_elapsed;
  wire                    sweep_read;
  wire [        WAYS-1:0] sweep_write;
  wire [       ROW_W-1:0] sweep_row;
  wire                    ram_idle;
  wire [        WAYS-1:0] sweep_stale;
  wire [WAYS*ENTRY_W-1:0] slot_entries;
  wire [       AGE_W-1:0] oldest_key;
  wire [       WAY_W-1:0] pick_way;
  wire                    pick_hit;
  wire                    pick_evict;

  crs_history_ways #(
      .WAYS   (WAYS),
      .ROWS   (ROWS),
      .ROW_W  (ROW_W),
      .ENTRY_W(ENTRY_W),
      .F_VALID(F_VALID),
      .F_MAC  (F_MAC),
      .F_AGE  (F_AGE),
      .AGE_W  (AGE_W),
      .WAY_W  (WAY_W)
  ) u_ways (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (tick),
      .now_ahead    (now_ahead),
      .forget       (forget),
      .init_busy    (init_busy_reg),
      .init_row     (init_row_reg),
      .s1_valid     (s1_valid_reg),
      .s1_rows      (s1_rows_reg),
      .s2_mac       (s2_mac_reg),
      .s3_rows      (s3_rows_reg),
      .s3_mac       (s3_mac_reg),
      .way_write    (way_write),
      .write_way    (write_way),
      .write_row    (write_row),
      .write_entry  (entry_next),
      .write_elapsed(write_elapsed),
      .sweep_read   (sweep_read),
      .sweep_write  (sweep_write),
      .sweep_row    (sweep_row),
      .ram_idle     (ram_idle),
      .sweep_stale  (sweep_stale),
      .slot_entries (slot_entries),
      .oldest_key   (oldest_key),
      .pick_way     (pick_way),
      .pick_hit     (pick_hit),
      .pick_evict   (pick_evict)
  );

  // AGING SWEEP
  crs_history_sweep #(
      .WAYS (WAYS),
      .ROWS (ROWS),
      .ROW_W(ROW_W),
      .WAY_W(WAY_W)
  ) u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_busy  (init_busy_reg),
      .ram_idle   (ram_idle),
      .s2_valid   (s2_valid_reg),
      .s3_valid   (s3_valid_reg),
      .sweep_stale(sweep_stale),
      .way_write  (way_write),
      .write_way  (write_way),
      .write_row  (write_row),
      .sweep_read (sweep_read),
      .sweep_write(sweep_write),
      .sweep_row  (sweep_row),
      .sweep_due  (sweep_due)
  );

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
  wire stash_write;
  wire stash_write_valid;
  wire [STASH_W-1:0] stash_write_index;
  wire [ENTRY_W-1:0] stash_write_entry;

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

  // STAGE 4 AND RESPONSE
  crs_history_modify #(
      .WAYS   (WAYS),
      .ROW_W  (ROW_W),
      .MAP_LOG(MAP_LOG),
      .ENTRY_W(ENTRY_W),
      .F_VALID(F_VALID),
      .F_MAC  (F_MAC),
      .F_BASE (F_BASE),
      .F_MAP  (F_MAP),
      .F_AGE  (F_AGE),
      .AGE_W  (AGE_W),
      .WAY_W  (WAY_W),
      .STASH_W(STASH_W)
  ) u_modify (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick             (tick),
      .now              (now_reg),
      .now_ahead        (now_ahead),
      .req_dirs         (req_dirs),
      .s2_seq           (s2_seq_reg),
      .s3_kind          (s3_kind_reg),
      .s3_read          (s3_read_reg),
      .s3_port          (s3_port_reg),
      .s3_mac           (s3_mac_reg),
      .s3_seq           (s3_seq_reg),
      .s3_rows          (s3_rows_reg),
      .s4_valid         (s4_valid_reg),
      .move_now         (move_now),
      .s4_kind          (s4_kind_reg),
      .s4_port          (s4_port_reg),
      .s4_mac           (s4_mac_reg),
      .s4_seq           (s4_seq_reg),
      .slot_entries     (slot_entries),
      .pick_way         (pick_way),
      .pick_hit         (pick_hit),
      .pick_evict       (pick_evict),
      .oldest_key       (oldest_key),
      .stash_hit        (stash_hit),
      .stash_hit_index  (stash_hit_index),
      .stash_hit_entry  (stash_hit_entry),
      .stash_hit_elapsed(stash_hit_elapsed),
      .stash_put_index  (stash_put_index),
      .stash_put_live   (stash_put_live),
      .stash_write      (stash_write),
      .stash_write_valid(stash_write_valid),
      .stash_write_index(stash_write_index),
      .stash_write_entry(stash_write_entry),
      .way_write        (way_write),
      .write_way        (write_way),
      .write_row        (write_row),
      .entry_next       (entry_next),
      .write_elapsed    (write_elapsed),
      .rsp_valid        (rsp_valid),
      .rsp_dup          (rsp_dup),
      .rsp_behind       (rsp_behind),
      .ev_behind        (ev_behind),
      .ev_stash_ovf     (ev_stash_ovf),
      .ev_twin_loss     (ev_twin_loss)
  );

  // SLOT READ
  // Stage 3 sees the RAM merged with every write in flight, and the stash as
  // it stands, so the read shows the slot between two ops, never inside one.
  reg [ENTRY_W-1:0] read_entry;
  reg               read_found;

  always @(*) begin
    read_entry = slot_entries[s3_place_reg[WAY_W-1:0]*ENTRY_W+:ENTRY_W];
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

endmodule
