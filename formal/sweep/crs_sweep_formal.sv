// Formal harness that bounds a due sweep row of the hashed table under free lookups.
`include "crs_defs.vh"

module crs_sweep_formal #(
    parameter int ROWS       = 2,
    parameter int ROW_W      = 1,
    parameter int STASH      = 8,
    parameter int STASH_W    = 3,
    parameter int DATA_W     = 2,
    parameter int STAMP_W    = `CRS_STAMP_W,
    parameter int SWEEP_WAIT = 1
) (
    input logic               clk,
    input logic [        1:0] slot_kind,    // idle, frame or supervision op, table read
    input logic               read_first,   // op reads one cycle after issue
    input logic               read_second,  // op reads two cycles after issue
    input logic               write_op,     // op posts a write three cycles after issue
    input logic [        1:0] lk_key,       // MAC drawn from four values
    input logic [  ROW_W-1:0] lk_row,
    input logic [        3:0] way_fresh,
    input logic [        3:0] way_keep,
    input logic [  STASH-1:0] stash_fresh,
    input logic [  STASH-1:0] stash_keep,
    input logic [        7:0] way_rank,     // ages below four ticks
    input logic [2*STASH-1:0] stash_rank,
    input logic               peek_stash,
    input logic [        1:0] peek_way,
    input logic [STASH_W-1:0] peek_index,
    input logic               wr_stash,
    input logic [        1:0] wr_way,
    input logic [  ROW_W-1:0] wr_row,
    input logic [STASH_W-1:0] wr_index,
    input logic               wr_live,
    input logic [        1:0] wr_key,
    input logic [ DATA_W-1:0] wr_data,
    input logic               walk_start,
    input logic               walk_ready
);

  // Bound under check, the same as a_sweep_bound in the hashed table checker
  localparam int ROW_CYCLES = 16;
  localparam int KILL_CYCLES = 5;
  localparam int HOLD_CYCLES = 3;

  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_OP = 2'd1;
  localparam logic [1:0] KIND_READ = 2'd2;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ISSUE SLOTS
  // One slot every other cycle from the end of the init walk, as the lookup arbiter gives them.
  logic open_q;
  logic op1_q;
  logic op2_q;
  logic op3_q;
  logic read1_q;
  logic read2_q;
  logic write1_q;
  logic write2_q;
  logic write3_q;
  logic table1_q;
  logic init_done;
  logic wr_room;

  wire  open = init_done && open_q;
  wire  issue_op = open && (slot_kind == KIND_OP);
  wire  issue_read = open && (slot_kind == KIND_READ);
  wire  relocate_slot = open && (slot_kind == KIND_IDLE);

  // An op that posts a write is issued only with room in the buffer.
  always_comb begin
    if (open && write_op && (slot_kind == KIND_OP)) assume (wr_room);
    assume (slot_kind != 2'd3);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      op1_q    <= 1'b0;
      op2_q    <= 1'b0;
      op3_q    <= 1'b0;
      read1_q  <= 1'b0;
      read2_q  <= 1'b0;
      write1_q <= 1'b0;
      write2_q <= 1'b0;
      write3_q <= 1'b0;
      table1_q <= 1'b0;
    end else begin
      open_q   <= init_done && !open;
      op1_q    <= issue_op;
      op2_q    <= op1_q;
      op3_q    <= op2_q;
      read1_q  <= issue_op && read_first;
      read2_q  <= issue_op && read_second;
      write1_q <= issue_op && write_op;
      write2_q <= write1_q;
      write3_q <= write2_q;
      table1_q <= issue_read;
    end
  end

  logic read2_late_q;

  always_ff @(posedge clk) begin
    if (!rst_n) read2_late_q <= 1'b0;
    else read2_late_q <= read2_q;
  end

  wire lk_valid = read1_q || read2_late_q || table1_q;
  wire sweep_hold = op2_q || op3_q;
  wire wr_valid = write3_q;

  // MACS AND AGES
  wire [47:0] lk_mac = {46'd0, lk_key};
  wire [47:0] wr_mac = {46'd0, wr_key};
  logic [4*STAMP_W-1:0] way_age;
  logic [STASH*STAMP_W-1:0] stash_age;

  always_comb begin
    for (int w = 0; w < 4; w++) way_age[w*STAMP_W+:STAMP_W] = STAMP_W'(way_rank[2*w+:2]);
    for (int e = 0; e < STASH; e++) stash_age[e*STAMP_W+:STAMP_W] = STAMP_W'(stash_rank[2*e+:2]);
  end

  // TABLE
  logic                    res_hit;
  logic                    res_free;
  logic                    res_stash;
  logic [             1:0] res_way;
  logic [       ROW_W-1:0] res_row;
  logic [     STASH_W-1:0] res_index;
  logic [      DATA_W-1:0] res_data;
  logic                    res_reuse;
  logic [    4*DATA_W-1:0] way_data;
  logic [STASH*DATA_W-1:0] stash_data;
  logic [     48+DATA_W:0] peek_entry;
  logic                    live_drop;
  logic                    walk_valid;
  logic [            47:0] walk_mac;
  logic                    walk_done;
  logic                    walk_begin;
  logic [             1:0] walk_mark;

  crs_hash_table #(
      .ROWS      (ROWS),
      .ROW_W     (ROW_W),
      .DATA_W    (DATA_W),
      .STASH     (STASH),
      .STASH_W   (STASH_W),
      .WALK      (1),
      .MARK_AT   (0),
      .SWEEP_WAIT(SWEEP_WAIT)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .lk_valid     (lk_valid),
      .lk_mac       (lk_mac),
      .lk_direct    (table1_q),
      .lk_row       (lk_row),
      .res_hit      (res_hit),
      .res_free     (res_free),
      .res_stash    (res_stash),
      .res_way      (res_way),
      .res_row      (res_row),
      .res_index    (res_index),
      .res_data     (res_data),
      .res_reuse    (res_reuse),
      .way_data     (way_data),
      .way_fresh    (way_fresh),
      .way_keep     (way_keep),
      .stash_data   (stash_data),
      .stash_fresh  (stash_fresh),
      .stash_keep   (stash_keep),
      .way_age      (way_age),
      .stash_age    (stash_age),
      .peek_stash   (peek_stash),
      .peek_way     (peek_way),
      .peek_index   (peek_index),
      .peek_entry   (peek_entry),
      .wr_valid     (wr_valid),
      .wr_stash     (wr_stash),
      .wr_way       (wr_way),
      .wr_row       (wr_row),
      .wr_index     (wr_index),
      .wr_live      (wr_live),
      .wr_mac       (wr_mac),
      .wr_data      (wr_data),
      .wr_room      (wr_room),
      .relocate_slot(relocate_slot),
      .sweep_hold   (sweep_hold),
      .live_drop    (live_drop),
      .walk_start   (walk_start),
      .walk_valid   (walk_valid),
      .walk_mac     (walk_mac),
      .walk_ready   (walk_ready),
      .walk_done    (walk_done),
      .walk_begin   (walk_begin),
      .walk_mark    (walk_mark)
  );

  // DUE ROW BOUND
  localparam int COUNT_W = 8;
  logic [COUNT_W-1:0] due_q;
  logic [COUNT_W-1:0] kills_q;
  logic [COUNT_W-1:0] holds_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_table.sweep_due) begin
      due_q   <= '0;
      kills_q <= '0;
      holds_q <= '0;
    end else begin
      due_q   <= due_q + 1'b1;
      kills_q <= kills_q + COUNT_W'(u_table.sweep_kill);
      holds_q <= holds_q + COUNT_W'(sweep_hold);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (32'(due_q) <= ROW_CYCLES + KILL_CYCLES * 32'(kills_q) + HOLD_CYCLES * 32'(holds_q));
    end
  end

endmodule
