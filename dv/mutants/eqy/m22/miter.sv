// Gold and gate hashed tables side by side on the same inputs.
`include "crs_defs.vh"

module table_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        lk_valid,
    input logic [47:0] lk_mac,
    input logic        lk_direct,
    input logic        lk_row,
    input logic [ 3:0] way_fresh,
    input logic [ 3:0] way_keep,
    input logic [ 3:0] stash_fresh,
    input logic [ 3:0] stash_keep,
    input logic [63:0] way_age,
    input logic [63:0] stash_age,
    input logic        peek_stash,
    input logic [ 1:0] peek_way,
    input logic [ 1:0] peek_index,
    input logic        wr_valid,
    input logic        wr_stash,
    input logic [ 1:0] wr_way,
    input logic        wr_row,
    input logic [ 1:0] wr_index,
    input logic [ 1:0] wr_index_free,
    input logic        wr_live,
    input logic [47:0] wr_mac,
    input logic [ 1:0] wr_data,
    input logic        relocate_slot,
    input logic        sweep_hold,
    input logic        walk_start,
    input logic        walk_ready
);

  localparam ROWS = 2;
  localparam STASH = 4;
  localparam BUF_DEPTH = 4;

  // SIDE OUTPUTS
  // Output 0 is the gold table and output 1 the gate table.
  logic        init_done                                                         [2];
  logic        res_hit                                                           [2];
  logic        res_free                                                          [2];
  logic        res_stash                                                         [2];
  logic [ 1:0] res_way                                                           [2];
  logic        res_row                                                           [2];
  logic [ 1:0] res_index                                                         [2];
  logic [ 1:0] res_data                                                          [2];
  logic        res_reuse                                                         [2];
  logic [ 7:0] way_data                                                          [2];
  logic [ 7:0] stash_data                                                        [2];
  logic [50:0] peek_entry                                                        [2];
  logic        wr_room                                                           [2];
  logic        live_drop                                                         [2];
  logic        walk_valid                                                        [2];
  logic [47:0] walk_mac                                                          [2];
  logic        walk_done                                                         [2];
  logic        walk_begin                                                        [2];
  logic [ 1:0] walk_mark                                                         [2];

  // The gate side sees another index whenever no stash write is asked for.
  wire  [ 1:0] gate_wr_index = (wr_valid && wr_stash) ? wr_index : wr_index_free;

  gold_crs_hash_table #(
      .ROWS   (ROWS),
      .ROW_W  (1),
      .DATA_W (2),
      .STASH  (STASH),
      .STASH_W(2)
  ) u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done[0]),
      .lk_valid     (lk_valid),
      .lk_mac       (lk_mac),
      .lk_direct    (lk_direct),
      .lk_row       (lk_row),
      .res_hit      (res_hit[0]),
      .res_free     (res_free[0]),
      .res_stash    (res_stash[0]),
      .res_way      (res_way[0]),
      .res_row      (res_row[0]),
      .res_index    (res_index[0]),
      .res_data     (res_data[0]),
      .res_reuse    (res_reuse[0]),
      .way_data     (way_data[0]),
      .way_fresh    (way_fresh),
      .way_keep     (way_keep),
      .stash_data   (stash_data[0]),
      .stash_fresh  (stash_fresh),
      .stash_keep   (stash_keep),
      .way_age      (way_age),
      .stash_age    (stash_age),
      .peek_stash   (peek_stash),
      .peek_way     (peek_way),
      .peek_index   (peek_index),
      .peek_entry   (peek_entry[0]),
      .wr_valid     (wr_valid),
      .wr_stash     (wr_stash),
      .wr_way       (wr_way),
      .wr_row       (wr_row),
      .wr_index     (wr_index),
      .wr_live      (wr_live),
      .wr_mac       (wr_mac),
      .wr_data      (wr_data),
      .wr_room      (wr_room[0]),
      .relocate_slot(relocate_slot),
      .sweep_hold   (sweep_hold),
      .live_drop    (live_drop[0]),
      .walk_start   (walk_start),
      .walk_valid   (walk_valid[0]),
      .walk_mac     (walk_mac[0]),
      .walk_ready   (walk_ready),
      .walk_done    (walk_done[0]),
      .walk_begin   (walk_begin[0]),
      .walk_mark    (walk_mark[0])
  );

  gate_crs_hash_table #(
      .ROWS   (ROWS),
      .ROW_W  (1),
      .DATA_W (2),
      .STASH  (STASH),
      .STASH_W(2)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done[1]),
      .lk_valid     (lk_valid),
      .lk_mac       (lk_mac),
      .lk_direct    (lk_direct),
      .lk_row       (lk_row),
      .res_hit      (res_hit[1]),
      .res_free     (res_free[1]),
      .res_stash    (res_stash[1]),
      .res_way      (res_way[1]),
      .res_row      (res_row[1]),
      .res_index    (res_index[1]),
      .res_data     (res_data[1]),
      .res_reuse    (res_reuse[1]),
      .way_data     (way_data[1]),
      .way_fresh    (way_fresh),
      .way_keep     (way_keep),
      .stash_data   (stash_data[1]),
      .stash_fresh  (stash_fresh),
      .stash_keep   (stash_keep),
      .way_age      (way_age),
      .stash_age    (stash_age),
      .peek_stash   (peek_stash),
      .peek_way     (peek_way),
      .peek_index   (peek_index),
      .peek_entry   (peek_entry[1]),
      .wr_valid     (wr_valid),
      .wr_stash     (wr_stash),
      .wr_way       (wr_way),
      .wr_row       (wr_row),
      .wr_index     (gate_wr_index),
      .wr_live      (wr_live),
      .wr_mac       (wr_mac),
      .wr_data      (wr_data),
      .wr_room      (wr_room[1]),
      .relocate_slot(relocate_slot),
      .sweep_hold   (sweep_hold),
      .live_drop    (live_drop[1]),
      .walk_start   (walk_start),
      .walk_valid   (walk_valid[1]),
      .walk_mac     (walk_mac[1]),
      .walk_ready   (walk_ready),
      .walk_done    (walk_done[1]),
      .walk_begin   (walk_begin[1]),
      .walk_mark    (walk_mark[1])
  );

  // SAME STATE
  // Every register of the two sides, so that one step of induction closes.
  logic state_same;
  logic rams_same;
  logic stash_same;
  logic buffer_same;

  always_comb begin
    state_same = (u_gold.init_busy_reg == u_gate.init_busy_reg) &&
        (u_gold.init_row_reg == u_gate.init_row_reg) &&
        (u_gold.stash_live_reg == u_gate.stash_live_reg) &&
        (u_gold.move_next_reg == u_gate.move_next_reg) &&
        (u_gold.move_read_reg == u_gate.move_read_reg) &&
        (u_gold.move_index_reg == u_gate.move_index_reg) &&
        (u_gold.move_mac_reg == u_gate.move_mac_reg) &&
        (u_gold.buf_count_reg == u_gate.buf_count_reg) &&
        (u_gold.walk_busy_reg == u_gate.walk_busy_reg) &&
        (u_gold.rd_move_reg == u_gate.rd_move_reg) &&
        (u_gold.rd_walk_reg == u_gate.rd_walk_reg) &&
        (u_gold.rd_sweep_reg == u_gate.rd_sweep_reg) &&
        (u_gold.rd_direct_reg == u_gate.rd_direct_reg) &&
        (u_gold.rd_mac_reg == u_gate.rd_mac_reg) &&
        (u_gold.sweep_row_reg == u_gate.sweep_row_reg) &&
        (u_gold.walk_row_reg == u_gate.walk_row_reg) &&
        (u_gold.swap_way_reg == u_gate.swap_way_reg) &&
        (u_gold.sweep_index_reg == u_gate.sweep_index_reg) &&
        (u_gold.sweep_wait_reg == u_gate.sweep_wait_reg) &&
        (u_gold.walk_stash_reg == u_gate.walk_stash_reg) &&
        (u_gold.walk_last_reg == u_gate.walk_last_reg) &&
        (u_gold.walk_done_reg == u_gate.walk_done_reg) &&
        (u_gold.walk_hold_reg == u_gate.walk_hold_reg);
    // Stash rows and their clock gate latches, one line per entry because generate blocks take
    // constant indices only.
    stash_same =
        (u_gold.g_stash_row[0].mac_reg == u_gate.g_stash_row[0].mac_reg) &&
        (u_gold.g_stash_row[0].data_reg == u_gate.g_stash_row[0].data_reg) &&
        (u_gold.g_stash_row[0].u_gate.u_cell.enable_latch ==
         u_gate.g_stash_row[0].u_gate.u_cell.enable_latch) &&
        (u_gold.g_stash_row[1].mac_reg == u_gate.g_stash_row[1].mac_reg) &&
        (u_gold.g_stash_row[1].data_reg == u_gate.g_stash_row[1].data_reg) &&
        (u_gold.g_stash_row[1].u_gate.u_cell.enable_latch ==
         u_gate.g_stash_row[1].u_gate.u_cell.enable_latch) &&
        (u_gold.g_stash_row[2].mac_reg == u_gate.g_stash_row[2].mac_reg) &&
        (u_gold.g_stash_row[2].data_reg == u_gate.g_stash_row[2].data_reg) &&
        (u_gold.g_stash_row[2].u_gate.u_cell.enable_latch ==
         u_gate.g_stash_row[2].u_gate.u_cell.enable_latch) &&
        (u_gold.g_stash_row[3].mac_reg == u_gate.g_stash_row[3].mac_reg) &&
        (u_gold.g_stash_row[3].data_reg == u_gate.g_stash_row[3].data_reg) &&
        (u_gold.g_stash_row[3].u_gate.u_cell.enable_latch ==
         u_gate.g_stash_row[3].u_gate.u_cell.enable_latch);
    buffer_same = 1'b1;
    for (int b = 0; b < BUF_DEPTH; b++) begin
      buffer_same = buffer_same && (u_gold.buf_way_reg[b] == u_gate.buf_way_reg[b]) &&
          (u_gold.buf_row_reg[b] == u_gate.buf_row_reg[b]) &&
          (u_gold.buf_entry_reg[b] == u_gate.buf_entry_reg[b]);
    end
    for (int w = 0; w < 4; w++) begin
      buffer_same = buffer_same && (u_gold.rd_row_reg[w] == u_gate.rd_row_reg[w]);
    end
    rams_same =
        (u_gold.g_way[0].u_ram.g_flops.mem[0] == u_gate.g_way[0].u_ram.g_flops.mem[0]) &&
        (u_gold.g_way[0].u_ram.g_flops.mem[1] == u_gate.g_way[0].u_ram.g_flops.mem[1]) &&
        (u_gold.g_way[1].u_ram.g_flops.mem[0] == u_gate.g_way[1].u_ram.g_flops.mem[0]) &&
        (u_gold.g_way[1].u_ram.g_flops.mem[1] == u_gate.g_way[1].u_ram.g_flops.mem[1]) &&
        (u_gold.g_way[2].u_ram.g_flops.mem[0] == u_gate.g_way[2].u_ram.g_flops.mem[0]) &&
        (u_gold.g_way[2].u_ram.g_flops.mem[1] == u_gate.g_way[2].u_ram.g_flops.mem[1]) &&
        (u_gold.g_way[3].u_ram.g_flops.mem[0] == u_gate.g_way[3].u_ram.g_flops.mem[0]) &&
        (u_gold.g_way[3].u_ram.g_flops.mem[1] == u_gate.g_way[3].u_ram.g_flops.mem[1]) &&
        (u_gold.g_way[0].u_ram.g_flops.rdata_reg == u_gate.g_way[0].u_ram.g_flops.rdata_reg) &&
        (u_gold.g_way[1].u_ram.g_flops.rdata_reg == u_gate.g_way[1].u_ram.g_flops.rdata_reg) &&
        (u_gold.g_way[2].u_ram.g_flops.rdata_reg == u_gate.g_way[2].u_ram.g_flops.rdata_reg) &&
        (u_gold.g_way[3].u_ram.g_flops.rdata_reg == u_gate.g_way[3].u_ram.g_flops.rdata_reg);
  end

  // Both sides start from one state, whatever it is.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (state_same && stash_same && buffer_same && rams_same);
    if (started) begin
      assert (state_same);
      assert (stash_same);
      assert (buffer_same);
      assert (rams_same);
    end

    // OUTPUTS
    // The stash index is compared only where it names a stash entry.
    assert (init_done[0] == init_done[1]);
    assert (res_hit[0] == res_hit[1]);
    assert (res_free[0] == res_free[1]);
    assert (res_stash[0] == res_stash[1]);
    assert (res_way[0] == res_way[1]);
    assert (res_row[0] == res_row[1]);
    assert (!res_stash[0] || (res_index[0] == res_index[1]));
    assert (res_data[0] == res_data[1]);
    assert (res_reuse[0] == res_reuse[1]);
    assert (way_data[0] == way_data[1]);
    assert (stash_data[0] == stash_data[1]);
    assert (peek_entry[0] == peek_entry[1]);
    assert (wr_room[0] == wr_room[1]);
    assert (live_drop[0] == live_drop[1]);
    assert (walk_valid[0] == walk_valid[1]);
    assert (walk_mac[0] == walk_mac[1]);
    assert (walk_done[0] == walk_done[1]);
    assert (walk_begin[0] == walk_begin[1]);
    assert (walk_mark[0] == walk_mark[1]);
  end

endmodule
