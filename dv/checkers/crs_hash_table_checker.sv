// Assertions bound into the hashed tables.
`include "crs_defs.vh"

module crs_hash_table_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        walk_begin,
    input logic        walk_valid,
    input logic        walk_ready,
    input logic [47:0] walk_mac,
    input logic        walk_busy,
    input logic        walk_stash,
    input logic [ 1:0] walk_mark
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

  c_third_walk :
  cover property (walk_begin && walks_q >= 2);

  c_stash_step :
  cover property (walk_busy && walk_stash && walk_valid);

endmodule

bind crs_hash_table crs_hash_table_checker u_hash_table_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .walk_begin(walk_begin),
    .walk_valid(walk_valid),
    .walk_ready(walk_ready),
    .walk_mac  (walk_mac),
    .walk_busy (walk_busy_reg),
    .walk_stash(walk_stash_reg),
    .walk_mark (walk_mark)
);
