// Assertions bound into the hashed tables.
`include "crs_defs.vh"

module crs_hash_table_checker #(
    parameter int WALK    = 0,
    parameter int MARK_AT = 0,
    parameter int DATA_W  = 2,
    parameter int STASH   = 8,
    parameter int ENTRY_W = 51,
    parameter int ROW_W   = 7
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    walk_begin,
    input logic                    walk_valid,
    input logic                    walk_ready,
    input logic [            47:0] walk_mac,
    input logic                    walk_busy,
    input logic                    walk_stash,
    input logic [             1:0] walk_mark,
    input logic                    post_valid,
    input logic [     ENTRY_W-1:0] post_entry,
    input logic [STASH*DATA_W-1:0] stash_data,
    input logic                    init_busy,
    input logic                    lk_valid,
    input logic                    sweep_hold,
    input logic [       ROW_W-1:0] sweep_row,
    input logic                    sweep_kill,
    input logic                    stash_kill,
    input logic                    move,
    input logic                    stash_swap,
    input logic [      DATA_W-1:0] swap_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ONE HAND-OVER PER WALK
  // Every MAC handed over since the walk started, however many walks have run.
  bit handed  [logic [47:0]];
  int walks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed.delete();
      walks_q <= 0;
    end else if (walk_begin) begin
      handed.delete();
      walks_q <= walks_q + 1;
    end else if (walk_valid && walk_ready) begin
      a_walk_once :
      assert (!handed.exists(walk_mac))
      else $error("walk %0d hands over %012x a second time", walks_q, walk_mac);
      handed[walk_mac] = 1'b1;
    end
  end

  // WALK MARK
  a_mark_in_walk :
  assert property (walk_mark[1] |-> walk_busy);

  a_begin_idle :
  assert property (walk_begin |-> !walk_busy && !walk_valid);

  // MARKS WRITTEN
  // A mark that outlives the walk after its own is read as a mark of the walk two later, whose
  // parity is the same, and that walk would leave the entry out. Every way write and every visible
  // stash mark must therefore name the latest walk.
  localparam int M_SET = MARK_AT + 1;
  localparam int M_PARITY = MARK_AT;

  logic [STASH-1:0] stash_old_mark;

  always_comb begin
    for (int s = 0; s < STASH; s++) begin
      stash_old_mark[s] = stash_data[s*DATA_W+M_SET] && (stash_data[s*DATA_W+M_PARITY] != walk_mark[0]);
    end
  end

  a_post_mark :
  assert property (WALK == 0 || !(post_valid && post_entry[M_SET] && (post_entry[M_PARITY] != walk_mark[0])))
  else $error("way write carries the mark of an earlier walk");

  a_stash_mark :
  assert property (WALK == 0 || stash_old_mark == '0)
  else $error("stash entry %b carries the mark of an earlier walk", stash_old_mark);

  // SWEEP PROGRESS
  // Lookups, a walk and a chain of relocation moves can each keep the read port or the write
  // buffer from the sweep for a long time. A relocation read that moves nothing takes at most
  // every other cycle, and the buffer then empties in a few, so once none of the three has been
  // seen for SWEEP_QUIET cycles the sweep must have taken a row or removed an entry in that time.
  localparam int SWEEP_QUIET = 32;
  logic [ROW_W-1:0] sweep_row_q;
  logic [7:0] sweep_waited;
  logic [7:0] lookup_quiet;

  always_ff @(posedge clk) begin
    sweep_row_q <= sweep_row;
    if (!rst_n || init_busy || sweep_kill || stash_kill || (sweep_row != sweep_row_q))
      sweep_waited <= '0;
    else if (sweep_waited != '1) sweep_waited <= sweep_waited + 1'b1;
    if (!rst_n || init_busy || lk_valid || sweep_hold || walk_busy || move) lookup_quiet <= '0;
    else if (lookup_quiet != '1) lookup_quiet <= lookup_quiet + 1'b1;
  end

  a_sweep_progress :
  assert property (!(lookup_quiet >= 8'(SWEEP_QUIET) && sweep_waited >= 8'(SWEEP_QUIET)))
  else $error("sweep made no progress in %0d quiet cycles", SWEEP_QUIET);

  c_swap_old_mark :
  cover property (WALK != 0 && stash_swap && swap_data[M_SET] && (swap_data[M_PARITY] != walk_mark[0]));

  c_third_walk :
  cover property (walk_begin && walks_q >= 2);

  c_stash_step :
  cover property (walk_busy && walk_stash && walk_valid);

endmodule

bind crs_hash_table crs_hash_table_checker #(
    .WALK   (WALK),
    .MARK_AT(MARK_AT),
    .DATA_W (DATA_W),
    .STASH  (STASH),
    .ENTRY_W(ENTRY_W),
    .ROW_W  (ROW_W)
) u_hash_table_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .walk_begin(walk_begin),
    .walk_valid(walk_valid),
    .walk_ready(walk_ready),
    .walk_mac  (walk_mac),
    .walk_busy (walk_busy_reg),
    .walk_stash(walk_stash_reg),
    .walk_mark (walk_mark),
    .post_valid(post_valid),
    .post_entry(post_entry),
    .stash_data(stash_data),
    .init_busy (init_busy_reg),
    .lk_valid  (lk_valid),
    .sweep_hold(sweep_hold),
    .sweep_row (sweep_row_reg),
    .sweep_kill(sweep_kill),
    .stash_kill(stash_kill),
    .move      (move),
    .stash_swap(stash_swap),
    .swap_data (merged[swap_way_reg][DATA_W-1:0])
);
