// Gold and gate history tables side by side on the same inputs.
// The gate starts its tick count at all ones, so its count and every stamp it holds in a valid
// entry stay one below the gold's, and each age is a difference of two of them, so both sides age,
// rank and forget alike.
`include "crs_defs.vh"

module history_miter (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tick,
    input logic [               15:0] forget,
    input logic                       req_valid,
    input logic [    `CRS_HOPK_W-1:0] req_kind,
    input logic [    `CRS_PORT_W-1:0] req_port,
    input logic [               47:0] req_mac,
    input logic [               15:0] req_seq,
    input logic [     `CRS_DIR_W-1:0] req_dirs,
    input logic                       req_read,
    input logic [`CRS_TBL_SLOT_W-1:0] req_slot
);

  localparam int WAYS = 2;
  localparam int ROWS = 2;
  localparam int STASH = 2;
  localparam int MAP_LOG = 1;
  localparam int DIR_W = `CRS_DIR_W;
  localparam int MAPS_W = DIR_W * (1 << MAP_LOG);
  localparam int AGE_W = `CRS_STAMP_W + 1;
  localparam int F_AGE = 1 + 48 + 16 + MAPS_W;
  localparam int ENTRY_W = F_AGE + AGE_W;
  localparam logic [1:0] SWEEP_CHECK = 2'd1;

  // SIDE OUTPUTS
  // Output 0 is the gold table and output 1 the gate table.
  logic                         init_done   [2];
  logic                         rsp_valid   [2];
  logic [            DIR_W-1:0] rsp_dup     [2];
  logic                         rsp_behind  [2];
  logic                         ev_behind   [2];
  logic                         ev_stash_ovf[2];
  logic                         ev_twin_loss[2];
  logic [`CRS_STASH_FILL_W-1:0] stash_fill  [2];
  logic                         read_valid  [2];
  logic                         read_live   [2];
  logic [                 47:0] read_mac    [2];
  logic [                 15:0] read_base   [2];
  logic [     `CRS_STAMP_W-1:0] read_age    [2];
  logic [           MAPS_W-1:0] read_maps   [2];

  gold_crs_history #(
      .WAYS   (WAYS),
      .ROWS   (ROWS),
      .ROW_W  (1),
      .STASH  (STASH),
      .MAP_LOG(MAP_LOG)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .cfg_hist_forget(forget),
      .init_done      (init_done[0]),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_port       (req_port),
      .req_mac        (req_mac),
      .req_seq        (req_seq),
      .req_dirs       (req_dirs),
      .req_read       (req_read),
      .req_slot       (req_slot),
      .rsp_valid      (rsp_valid[0]),
      .rsp_dup        (rsp_dup[0]),
      .rsp_behind     (rsp_behind[0]),
      .ev_behind      (ev_behind[0]),
      .ev_stash_ovf   (ev_stash_ovf[0]),
      .ev_twin_loss   (ev_twin_loss[0]),
      .stash_fill     (stash_fill[0]),
      .read_valid     (read_valid[0]),
      .read_live      (read_live[0]),
      .read_mac       (read_mac[0]),
      .read_base      (read_base[0]),
      .read_age       (read_age[0]),
      .read_maps      (read_maps[0])
  );

  gate_crs_history #(
      .WAYS   (WAYS),
      .ROWS   (ROWS),
      .ROW_W  (1),
      .STASH  (STASH),
      .MAP_LOG(MAP_LOG)
  ) u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .cfg_hist_forget(forget),
      .init_done      (init_done[1]),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_port       (req_port),
      .req_mac        (req_mac),
      .req_seq        (req_seq),
      .req_dirs       (req_dirs),
      .req_read       (req_read),
      .req_slot       (req_slot),
      .rsp_valid      (rsp_valid[1]),
      .rsp_dup        (rsp_dup[1]),
      .rsp_behind     (rsp_behind[1]),
      .ev_behind      (ev_behind[1]),
      .ev_stash_ovf   (ev_stash_ovf[1]),
      .ev_twin_loss   (ev_twin_loss[1]),
      .stash_fill     (stash_fill[1]),
      .read_valid     (read_valid[1]),
      .read_live      (read_live[1]),
      .read_mac       (read_mac[1]),
      .read_base      (read_base[1]),
      .read_age       (read_age[1]),
      .read_maps      (read_maps[1])
  );

  // ENTRY RELATION
  // Nothing reads an invalid way entry beyond its valid bit.
  function automatic logic same_entry(input logic [ENTRY_W-1:0] gold,
                                      input logic [ENTRY_W-1:0] gate);
    return gold[F_AGE-1:0] == gate[F_AGE-1:0] && gate[F_AGE+:AGE_W] == gold[F_AGE+:AGE_W] - 1'b1;
  endfunction

  function automatic logic related(input logic [ENTRY_W-1:0] gold, input logic [ENTRY_W-1:0] gate);
    return gold[0] == gate[0] && (!gold[0] || same_entry(gold, gate));
  endfunction

  // A relocation carries its entry's stamp in the 16-bit sequence field.
  function automatic logic relocation(input logic [`CRS_HOPK_W-1:0] kind, input logic read);
    return kind == `CRS_HOPK_NONE && !read;
  endfunction

  function automatic logic seq_related(input logic [15:0] gold, input logic [15:0] gate,
                                       input logic [`CRS_HOPK_W-1:0] kind, input logic read);
    return gate == gold - {15'd0, relocation(kind, read)};
  endfunction

  // CONTROL AND TABLES
  `define CRS_MEM_RELATED(w, r) \
      related(u_gold.u_ways.g_way[w].u_ram.g_flops.mem[r], \
              u_gate.u_ways.g_way[w].u_ram.g_flops.mem[r])

  logic state_same;
  logic rams_related;
  logic stash_related;
  logic offer_related;

  always_comb begin
    state_same = (u_gate.now_reg == u_gold.now_reg - 1'b1) &&
        (u_gold.init_busy_reg == u_gate.init_busy_reg) &&
        (u_gold.init_row_reg == u_gate.init_row_reg) &&
        (u_gold.u_sweep.sweep_state_reg == u_gate.u_sweep.sweep_state_reg) &&
        (u_gold.u_sweep.sweep_row_reg == u_gate.u_sweep.sweep_row_reg) &&
        (u_gold.u_sweep.sweep_kill_reg == u_gate.u_sweep.sweep_kill_reg) &&
        (u_gold.u_sweep.sweep_wait_reg == u_gate.u_sweep.sweep_wait_reg) &&
        (u_gold.s1_valid_reg == u_gate.s1_valid_reg) &&
        (u_gold.s2_valid_reg == u_gate.s2_valid_reg) &&
        (u_gold.s3_valid_reg == u_gate.s3_valid_reg) &&
        (u_gold.s4_valid_reg == u_gate.s4_valid_reg) &&
        (u_gold.s1_read_reg == u_gate.s1_read_reg) &&
        (u_gold.s2_read_reg == u_gate.s2_read_reg) &&
        (u_gold.s3_read_reg == u_gate.s3_read_reg) &&
        (u_gold.u_ways.s5_write_reg == u_gate.u_ways.s5_write_reg) &&
        (u_gold.u_ways.s6_write_reg == u_gate.u_ways.s6_write_reg) &&
        (u_gold.u_ways.s7_write_reg == u_gate.u_ways.s7_write_reg) &&
        (u_gold.u_ways.s6_defer_reg == u_gate.u_ways.s6_defer_reg) &&
        (u_gold.u_modify.rec_valid_reg == u_gate.u_modify.rec_valid_reg) &&
        (u_gold.u_modify.rec_held_reg == u_gate.u_modify.rec_held_reg) &&
        (u_gold.u_modify.rec_mac_reg[0] == u_gate.u_modify.rec_mac_reg[0]) &&
        (u_gold.u_modify.rec_mac_reg[1] == u_gate.u_modify.rec_mac_reg[1]) &&
        (u_gold.u_modify.rec_seq_reg[0] == u_gate.u_modify.rec_seq_reg[0]) &&
        (u_gold.u_modify.rec_seq_reg[1] == u_gate.u_modify.rec_seq_reg[1]) &&
        (u_gold.u_modify.rec_dirs_reg[0] == u_gate.u_modify.rec_dirs_reg[0]) &&
        (u_gold.u_modify.rec_dirs_reg[1] == u_gate.u_modify.rec_dirs_reg[1]) &&
        (u_gold.u_modify.rec_twin_reg[0] == u_gate.u_modify.rec_twin_reg[0]) &&
        (u_gold.u_modify.rec_twin_reg[1] == u_gate.u_modify.rec_twin_reg[1]) &&
        (u_gold.u_stash.valid_reg == u_gate.u_stash.valid_reg) &&
        (u_gold.u_stash.tried_reg == u_gate.u_stash.tried_reg) &&
        (u_gold.u_stash.ranked_reg == u_gate.u_stash.ranked_reg) &&
        (u_gold.u_stash.move_valid == u_gate.u_stash.move_valid) &&
        (u_gold.u_stash.live_count == u_gate.u_stash.live_count);

    rams_related = `CRS_MEM_RELATED(0, 0) && `CRS_MEM_RELATED(0, 1) && `CRS_MEM_RELATED(1, 0) &&
        `CRS_MEM_RELATED(1, 1);

    // A stash entry is valid by the stash's own bit, and then holds a valid way entry.
    stash_related = (!u_gold.u_stash.valid_reg[0] ||
                     (u_gold.u_stash.entry_reg[0][0] &&
                      same_entry(u_gold.u_stash.entry_reg[0], u_gate.u_stash.entry_reg[0]))) &&
        (!u_gold.u_stash.valid_reg[1] ||
         (u_gold.u_stash.entry_reg[1][0] &&
          same_entry(u_gold.u_stash.entry_reg[1], u_gate.u_stash.entry_reg[1])));

    offer_related = !u_gold.u_stash.move_valid ||
        ((u_gold.u_stash.move_index == u_gate.u_stash.move_index) &&
         (u_gold.u_stash.move_mac == u_gate.u_stash.move_mac) &&
         (u_gate.u_stash.move_age == u_gold.u_stash.move_age - 1'b1));
  end

  // PIPELINE
  // Each stage matches while it holds an op, and the RAM read data while a stage or the sweep
  // still uses it.
  logic pipe_s1;
  logic pipe_s2;
  logic pipe_s3;
  logic pipe_s3_ways;
  logic pipe_rdata;
  logic pipe_s4;
  logic pipe_s5;
  logic pipe_s6;
  logic pipe_s7;

  // Stages 1 to 3 carry an op's request unchanged
  `define CRS_FRONT_MATCH(n) \
      (!u_gold.s``n``_valid_reg || \
       ((u_gold.s``n``_kind_reg == u_gate.s``n``_kind_reg) && \
        (u_gold.s``n``_port_reg == u_gate.s``n``_port_reg) && \
        (u_gold.s``n``_mac_reg == u_gate.s``n``_mac_reg) && \
        (u_gold.s``n``_rows_reg == u_gate.s``n``_rows_reg) && \
        (u_gold.s``n``_place_reg == u_gate.s``n``_place_reg) && \
        (u_gold.s``n``_index_reg == u_gate.s``n``_index_reg) && \
        seq_related(u_gold.s``n``_seq_reg, u_gate.s``n``_seq_reg, u_gold.s``n``_kind_reg, \
                    u_gold.s``n``_read_reg)))

  // Stages 5 to 7 carry a write
  `define CRS_WRITE_MATCH(n) \
      (!u_gold.u_ways.s``n``_write_reg || \
       ((u_gold.u_ways.s``n``_way_reg == u_gate.u_ways.s``n``_way_reg) && \
        (u_gold.u_ways.s``n``_row_reg == u_gate.u_ways.s``n``_row_reg) && \
        same_entry(u_gold.u_ways.s``n``_entry_reg, u_gate.u_ways.s``n``_entry_reg) && \
        (u_gold.u_ways.s``n``_elapsed_reg == u_gate.u_ways.s``n``_elapsed_reg)))

  always_comb begin
    pipe_s1 = `CRS_FRONT_MATCH(1);

    pipe_s2 = `CRS_FRONT_MATCH(2);

    pipe_s3 = `CRS_FRONT_MATCH(3) &&
        (!u_gold.s3_valid_reg || !relocation(u_gold.s3_kind_reg, u_gold.s3_read_reg) ||
         u_gold.u_modify.s3_move_elapsed_reg == u_gate.u_modify.s3_move_elapsed_reg);

    pipe_s3_ways = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (u_gold.s3_valid_reg && u_gold.u_ways.ram_rdata[w*ENTRY_W]) begin
        pipe_s3_ways &= (u_gold.u_ways.s3_ram_match_reg[w] == u_gate.u_ways.s3_ram_match_reg[w]) &&
            (u_gold.u_ways.s3_ram_stale_reg[w] == u_gate.u_ways.s3_ram_stale_reg[w]) &&
            (u_gold.u_ways.s3_ram_elapsed_reg[w*AGE_W+:AGE_W] ==
             u_gate.u_ways.s3_ram_elapsed_reg[w*AGE_W+:AGE_W]);
      end
    end

    pipe_rdata = !(u_gold.s2_valid_reg || u_gold.s3_valid_reg ||
                   u_gold.u_sweep.sweep_state_reg == SWEEP_CHECK) ||
        (related(u_gold.u_ways.g_way[0].u_ram.g_flops.rdata_reg,
                 u_gate.u_ways.g_way[0].u_ram.g_flops.rdata_reg) &&
        related(u_gold.u_ways.g_way[1].u_ram.g_flops.rdata_reg,
                u_gate.u_ways.g_way[1].u_ram.g_flops.rdata_reg));

    // own and other compare sequences, which a relocation does not carry
    pipe_s4 = !u_gold.s4_valid_reg ||
        ((u_gold.s4_kind_reg == u_gate.s4_kind_reg) &&
         (u_gold.s4_port_reg == u_gate.s4_port_reg) &&
         (u_gold.s4_mac_reg == u_gate.s4_mac_reg) &&
         (u_gold.u_modify.s4_hit_reg == u_gate.u_modify.s4_hit_reg) &&
         (u_gold.u_modify.s4_move_reg == u_gate.u_modify.s4_move_reg) &&
         (u_gold.u_modify.s4_in_stash_reg == u_gate.u_modify.s4_in_stash_reg) &&
         (u_gold.u_modify.s4_evict_reg == u_gate.u_modify.s4_evict_reg) &&
         (u_gold.u_modify.s4_put_live_reg == u_gate.u_modify.s4_put_live_reg) &&
         (u_gold.u_modify.s4_way_reg == u_gate.u_modify.s4_way_reg) &&
         (u_gold.u_modify.s4_row_reg == u_gate.u_modify.s4_row_reg) &&
         (u_gold.u_modify.s4_stash_index_reg == u_gate.u_modify.s4_stash_index_reg) &&
         related(u_gold.u_modify.s4_entry_reg, u_gate.u_modify.s4_entry_reg) &&
        (u_gate.u_modify.s4_now_reg == u_gold.u_modify.s4_now_reg - 1'b1) &&
        (!u_gold.u_modify.s4_move_reg ||
         u_gold.u_modify.s4_move_elapsed_reg == u_gate.u_modify.s4_move_elapsed_reg) &&
        (u_gold.s4_kind_reg == `CRS_HOPK_NONE ||
         (u_gold.s4_seq_reg == u_gate.s4_seq_reg &&
          u_gold.u_modify.s4_own_reg == u_gate.u_modify.s4_own_reg &&
          u_gold.u_modify.s4_other_reg == u_gate.u_modify.s4_other_reg)));

    pipe_s5 = `CRS_WRITE_MATCH(5);

    pipe_s6 = `CRS_WRITE_MATCH(6);

    pipe_s7 = `CRS_WRITE_MATCH(7);
  end

  `undef CRS_MEM_RELATED
  `undef CRS_FRONT_MATCH
  `undef CRS_WRITE_MATCH

  // INPUTS
  // The lookup engine issues at most every other cycle.
  logic last_valid = 1'b0;

  always_ff @(posedge clk) last_valid <= req_valid;

  always_comb begin
    if (last_valid) assume (!req_valid);
  end

  // Both sides hash with the same combinational module, so equal MACs always give equal rows. The
  // solvers do not find this through the four S-box rounds within the time limit, so the fact is
  // given as an assumption. It holds for every run of the design and excludes none.
  always_comb begin
    if (u_gold.issue_mac == u_gate.issue_mac) assume (u_gold.hash_rows == u_gate.hash_rows);
  end

  // PROPERTIES
  // The first cycle is a reset, from any two states that match. The RAMs, the pipeline and the
  // offer hold leftovers of that cycle until the init walk is done.
  logic started = 1'b0;
  logic walked;

  always_ff @(posedge clk) started <= 1'b1;

  assign walked = started && init_done[0];

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (state_same && rams_related && stash_related && offer_related);
      assume (pipe_s1 && pipe_s2 && pipe_s3 && pipe_s3_ways && pipe_rdata);
      assume (pipe_s4 && pipe_s5 && pipe_s6 && pipe_s7);
    end

    if (started) begin
      assert (state_same);
      assert (stash_related);
    end

    if (walked) begin
      assert (rams_related);
      assert (offer_related);
      assert (pipe_s1);
      assert (pipe_s2);
      assert (pipe_s3);
      assert (pipe_s3_ways);
      assert (pipe_rdata);
      assert (pipe_s4);
      assert (pipe_s5);
      assert (pipe_s6);
      assert (pipe_s7);
    end

    // OUTPUTS
    if (started) begin
      assert (init_done[0] == init_done[1]);
      assert (rsp_valid[0] == rsp_valid[1]);
      assert (rsp_dup[0] == rsp_dup[1]);
      assert (rsp_behind[0] == rsp_behind[1]);
      assert (ev_behind[0] == ev_behind[1]);
      assert (ev_stash_ovf[0] == ev_stash_ovf[1]);
      assert (ev_twin_loss[0] == ev_twin_loss[1]);
      assert (stash_fill[0] == stash_fill[1]);
      assert (read_valid[0] == read_valid[1]);
    end
    if (started && read_valid[0]) begin
      assert (read_live[0] == read_live[1]);
      assert (read_mac[0] == read_mac[1]);
      assert (read_base[0] == read_base[1]);
      assert (read_age[0] == read_age[1]);
      assert (read_maps[0] == read_maps[1]);
    end
  end

endmodule
