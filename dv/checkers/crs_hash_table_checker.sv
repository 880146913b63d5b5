// Assertions bound into the hashed tables.
`include "crs_defs.vh"

module crs_hash_table_checker #(
    parameter int WALK    = 0,
    parameter int MARK_AT = 0,
    parameter int DATA_W  = 2,
    parameter int STASH   = 8,
    parameter int ENTRY_W = 51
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
    input logic                    sweep_hold,
    input logic                    sweep_due,
    input logic                    sweep_kill,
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

  // SWEEP BOUND
  // Once the sweep is due, its row must be done within SWEEP_ROW_CYCLES, plus SWEEP_KILL_CYCLES
  // for each removal it posts and SWEEP_HOLD_CYCLES for each cycle in which an op holds it off.
  // Relocation, walks and table reads earn nothing, so they cannot stretch the row.
  localparam int SWEEP_ROW_CYCLES = 16;
  localparam int SWEEP_KILL_CYCLES = 5;
  localparam int SWEEP_HOLD_CYCLES = 3;
  int due_cycles;
  int due_kills;
  int due_holds;

  always_ff @(posedge clk) begin
    if (!rst_n || !sweep_due) begin
      due_cycles <= 0;
      due_kills  <= 0;
      due_holds  <= 0;
    end else begin
      due_cycles <= due_cycles + 1;
      due_kills  <= due_kills + int'(sweep_kill);
      due_holds  <= due_holds + int'(sweep_hold);
    end
  end

  a_sweep_bound :
  assert property (!(sweep_due && due_cycles >
      SWEEP_ROW_CYCLES + SWEEP_KILL_CYCLES * due_kills + SWEEP_HOLD_CYCLES * due_holds))
  else $error("due row open %0d cycles, %0d removals, %0d holds", due_cycles, due_kills, due_holds);

  c_table_sweep_due :
  cover property (sweep_due && due_cycles == 4);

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
    .ENTRY_W(ENTRY_W)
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
    .sweep_hold(sweep_hold),
    .sweep_due (sweep_due),
    .sweep_kill(sweep_kill),
    .stash_swap(stash_swap),
    .swap_data (merged[swap_way_reg][DATA_W-1:0])
);
