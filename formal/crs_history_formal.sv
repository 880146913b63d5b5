// Formal harness that checks the history table against a shadow of one watched frame.
`include "crs_defs.vh"

module crs_history_formal (
    input logic                       clk,
    input logic                       req_valid,
    input logic [    `CRS_HOPK_W-1:0] req_kind,
    input logic [    `CRS_PORT_W-1:0] req_port,
    input logic [                2:0] req_key,
    input logic [               15:0] req_seq,
    input logic [     `CRS_DIR_W-1:0] req_dirs,
    input logic                       req_read,
    input logic [`CRS_TBL_SLOT_W-1:0] req_slot,
    input logic                       tick,
    input logic [                2:0] any_key,
    input logic [               15:0] any_seq,
    input logic [               15:0] any_forget
);

  localparam int WAYS = 2;
  localparam int ROWS = 2;
  localparam int ROW_W = 1;
  localparam int STASH = 2;
  localparam int MAP_LOG = 1;
  localparam int DIR_W = `CRS_DIR_W;
  localparam int AGE_W = 16;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // entry layout of crs_history at these sizes
  localparam int F_VALID = 0;
  localparam int F_MAC = 1;
  localparam int F_BASE = 1 + 48;
  localparam int F_MAP = F_BASE + 16;
  localparam int F_AGE = F_MAP + DIR_W * (1 << MAP_LOG);
  localparam int STAMP_W = `CRS_STAMP_W + 1;
  localparam int ENTRY_W = F_AGE + STAMP_W;

  // SOURCES
  // Five sources share the rows 1 and 1 of the two ways, and a sixth sits in rows 0 and 0.
  localparam logic [47:0] LONE_MAC = 48'h0000_0000_0003;

  function automatic logic [47:0] source_mac(input logic [2:0] key);
    case (key)
      3'd0: return 48'h0000_0000_0005;
      3'd1: return 48'h0000_0000_0008;
      3'd2: return 48'h0000_0000_0015;
      3'd3: return 48'h0000_0000_0016;
      3'd4: return 48'h0000_0000_0018;
      default: return LONE_MAC;
    endcase
  endfunction

  function automatic logic crowded(input logic [47:0] mac);
    return mac == 48'h5 || mac == 48'h8 || mac == 48'h15 || mac == 48'h16 || mac == 48'h18;
  endfunction

  wire  [     47:0] req_mac = source_mac(req_key);

  // WATCHED FRAME
  // The watched source, sequence and forget time are chosen freely in the
  // first cycle and held from then on.
  logic             started = 1'b0;
  logic [      2:0] watch_key;
  logic [     15:0] watch_seq;
  logic [AGE_W-1:0] forget;
  wire              rst_n = started;
  wire  [     47:0] watch_mac = source_mac(watch_key);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      watch_key <= any_key;
      watch_seq <= any_seq;
      forget    <= any_forget;
    end
  end

  // DESIGN
  // The design is never reset. It starts from any table contents that obey
  // the invariants below, with an idle pipeline, so a full set and a full
  // stash are there from the first cycle.
  logic             init_done;
  logic             rsp_valid;
  logic [DIR_W-1:0] rsp_dup;
  logic             rsp_behind;
  logic             ev_behind;
  logic             ev_stash_ovf;
  logic             ev_twin_loss;

  crs_history #(
      .WAYS   (WAYS),
      .ROWS   (ROWS),
      .ROW_W  (ROW_W),
      .STASH  (STASH),
      .MAP_LOG(MAP_LOG)
  ) u_history (
      .clk            (clk),
      .rst_n          (1'b1),
      .tick           (tick),
      .cfg_hist_forget(started ? forget : any_forget),
      .init_done      (init_done),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_port       (req_port),
      .req_mac        (req_mac),
      .req_seq        (req_seq),
      .req_dirs       (req_dirs),
      .req_read       (req_read),
      .req_slot       (req_slot),
      .rsp_valid      (rsp_valid),
      .rsp_dup        (rsp_dup),
      .rsp_behind     (rsp_behind),
      .ev_behind      (ev_behind),
      .ev_stash_ovf   (ev_stash_ovf),
      .ev_twin_loss   (ev_twin_loss),
      .stash_fill     (),
      .read_valid     (),
      .read_live      (),
      .read_mac       (),
      .read_base      (),
      .read_age       (),
      .read_maps      ()
  );

  // INITIAL STATE
  // Every valid entry holds one of the sources in one of its own candidate
  // slots, and no source is held twice. Bitmaps are free, and window bases
  // start within eight of the watched sequence. Ages are below 32,768 ticks,
  // because a stamp from the future would bring a forgotten entry back when
  // the tick count wraps. Only ages matter, so the tick count starts at zero.
  logic [ENTRY_W-1:0] slot0_row0;
  logic [ENTRY_W-1:0] slot0_row1;
  logic [ENTRY_W-1:0] slot1_row0;
  logic [ENTRY_W-1:0] slot1_row1;
  logic [ENTRY_W-1:0] stash0;
  logic [ENTRY_W-1:0] stash1;

  assign slot0_row0 = u_history.u_ways.g_way[0].u_ram.g_flops.mem[0];
  assign slot0_row1 = u_history.u_ways.g_way[0].u_ram.g_flops.mem[1];
  assign slot1_row0 = u_history.u_ways.g_way[1].u_ram.g_flops.mem[0];
  assign slot1_row1 = u_history.u_ways.g_way[1].u_ram.g_flops.mem[1];
  assign stash0 = u_history.u_stash.entry_reg[0];
  assign stash1 = u_history.u_stash.entry_reg[1];

  wire [ 1:0] stash_valid = u_history.u_stash.valid_reg;
  wire [47:0] mac00 = slot0_row0[F_MAC+:48];
  wire [47:0] mac01 = slot0_row1[F_MAC+:48];
  wire [47:0] mac10 = slot1_row0[F_MAC+:48];
  wire [47:0] mac11 = slot1_row1[F_MAC+:48];
  wire [47:0] mac_s0 = stash0[F_MAC+:48];
  wire [47:0] mac_s1 = stash1[F_MAC+:48];

  function automatic logic near(input logic [ENTRY_W-1:0] entry);
    logic [15:0] offset;
    offset = entry[F_BASE+:16] - any_seq + 16'd8;
    return !entry[F_VALID] || offset < 16'd16;
  endfunction

  function automatic logic young(input logic [ENTRY_W-1:0] entry);
    logic [STAMP_W-1:0] elapsed;
    elapsed = u_history.now_reg - entry[F_AGE+:STAMP_W];
    return !entry[F_VALID] || elapsed < STAMP_W'(32768);
  endfunction

  always_comb begin
    if (!started) begin
      assume (!slot0_row0[F_VALID] || mac00 == LONE_MAC);
      assume (!slot1_row0[F_VALID] || mac10 == LONE_MAC);
      assume (!slot0_row1[F_VALID] || crowded(mac01));
      assume (!slot1_row1[F_VALID] || crowded(mac11));
      assume (!stash_valid[0] || crowded(mac_s0) || mac_s0 == LONE_MAC);
      assume (!stash_valid[1] || crowded(mac_s1) || mac_s1 == LONE_MAC);

      assume (young(slot0_row0) && young(slot0_row1) && young(slot1_row0) && young(slot1_row1));
      assume (!stash_valid[0] || young(stash0));
      assume (!stash_valid[1] || young(stash1));
      assume (near(slot0_row0) && near(slot0_row1) && near(slot1_row0) && near(slot1_row1));
      assume (!stash_valid[0] || near(stash0));
      assume (!stash_valid[1] || near(stash1));

      assume (!(slot0_row0[F_VALID] && slot1_row0[F_VALID]));
      assume (!(slot0_row1[F_VALID] && slot1_row1[F_VALID] && mac01 == mac11));
      assume (!(stash_valid[0] && stash_valid[1] && mac_s0 == mac_s1));
      for (int i = 0; i < STASH; i++) begin
        if (stash_valid[i]) begin
          assume (!(slot0_row0[F_VALID] && mac00 == (i == 0 ? mac_s0 : mac_s1)));
          assume (!(slot1_row0[F_VALID] && mac10 == (i == 0 ? mac_s0 : mac_s1)));
          assume (!(slot0_row1[F_VALID] && mac01 == (i == 0 ? mac_s0 : mac_s1)));
          assume (!(slot1_row1[F_VALID] && mac11 == (i == 0 ? mac_s0 : mac_s1)));
        end
      end

      assume (u_history.now_reg == '0);
      assume (!u_history.init_busy_reg);
      assume (!u_history.s1_valid_reg && !u_history.s2_valid_reg);
      assume (!u_history.s3_valid_reg && !u_history.s4_valid_reg);
      assume (!u_history.u_ways.s5_write_reg && !u_history.u_ways.s6_write_reg);
      assume (!u_history.u_ways.s7_write_reg);
      assume (!u_history.u_ways.s6_defer_reg);
      assume (u_history.u_sweep.sweep_state_reg == 2'd0);
      assume (u_history.u_sweep.sweep_wait_reg <= 5'd16);
      assume (u_history.u_modify.rec_valid_reg == 2'b00);
      assume (!u_history.u_modify.rsp_valid_reg && !u_history.u_modify.ev_stash_ovf_reg);
      assume (!u_history.u_modify.ev_twin_loss_reg && !u_history.u_modify.ev_behind_reg);
    end
  end

  // LEGAL REQUESTS
  // Each ring port alternates header and end ops of one frame. Sequences
  // stay within eight of the watched one. With a window of two that still
  // reaches every window case, and the watched sequence itself is free, so
  // wrap is included. Table window reads are left to the testbench.
  logic        last_valid = 1'b0;
  logic [ 1:0] open_valid;
  logic [47:0] open_mac                                       [0:1];
  logic [15:0] open_seq                                       [0:1];

  wire         op = req_valid && (req_kind != `CRS_HOPK_NONE);
  wire         side = req_port[0];
  wire  [15:0] seq_offset = req_seq - watch_seq + 16'd16392;

  always_comb begin
    assume (req_key <= 3'd5);
    if (!started) assume (any_key <= 3'd5);
    if (req_valid) assume (started && init_done && !last_valid);
    if (op) assume (req_port[1] == 1'b0);
    if (op && req_kind == `CRS_HOPK_TEST) assume (!open_valid[side]);
    if (op && req_kind != `CRS_HOPK_TEST) begin
      assume (open_valid[side] && open_mac[side] == req_mac && open_seq[side] == req_seq);
    end
    if (op) assume (seq_offset[15:4] == 12'h400);
    assume (!req_read);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      open_valid <= 2'b00;
    end else begin
      last_valid <= req_valid;
      if (op) open_valid[side] <= req_kind == `CRS_HOPK_TEST;
    end
    if (op) begin
      open_mac[side] <= req_mac;
      open_seq[side] <= req_seq;
    end
  end

  // OP HISTORY
  localparam int DIRS_AT = `CRS_LK_DIRS_AT;
  logic [DIRS_AT+1:1] test_at;
  logic [DIRS_AT+1:1] commit_at;
  logic [DIRS_AT+1:1] end_at;
  logic [DIRS_AT+1:1] watch_at;
  logic [DIRS_AT+1:1] side_at;
  logic [  DIR_W-1:0] dirs_answered;

  wire                watched = (req_mac == watch_mac) && (req_seq == watch_seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_at   <= '0;
      commit_at <= '0;
      end_at    <= '0;
    end else begin
      test_at   <= {test_at[DIRS_AT:1], op && req_kind == `CRS_HOPK_TEST};
      commit_at <= {commit_at[DIRS_AT:1], op && req_kind == `CRS_HOPK_COMMIT};
      end_at    <= {end_at[DIRS_AT:1], op && req_kind != `CRS_HOPK_TEST};
    end
    watch_at <= {watch_at[DIRS_AT:1], watched};
    side_at <= {side_at[DIRS_AT:1], side};
    dirs_answered <= req_dirs;
  end

  // SHADOW OF THE WATCHED FRAME
  // taken holds the directions each port's open copy took, committed the
  // directions a good end has made final. Each comes with the ticks since
  // the entry was last written, and any stash overflow forgets everything,
  // because the overwritten entry may have been the watched one.
  logic [DIR_W-1:0] taken[0:1];
  logic [AGE_W-1:0] taken_age[0:1];
  logic [DIR_W-1:0] committed;
  logic [AGE_W-1:0] committed_age;

  wire stage4_side = side_at[DIRS_AT];
  wire answer_side = side_at[DIRS_AT+1];
  wire answer_watch = rsp_valid && watch_at[DIRS_AT+1];
  wire commit_watch = commit_at[DIRS_AT] && watch_at[DIRS_AT];
  wire [DIR_W-1:0] commit_dirs = (taken_age[stage4_side] < forget) ?
      taken[stage4_side] & ~req_dirs : '0;
  wire committed_live = committed_age < forget;
  wire [DIR_W-1:0] twin_dirs = (taken_age[!answer_side] < forget) ? taken[!answer_side] : '0;

  function automatic logic [AGE_W-1:0] aged(input logic [AGE_W-1:0] age);
    return (tick && age != AGE_MAX) ? age + 1'b1 : age;
  endfunction

  logic tick_before;

  always_ff @(posedge clk) begin
    tick_before <= tick;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken[0]      <= '0;
      taken[1]      <= '0;
      committed     <= '0;
      taken_age[0]  <= AGE_MAX;
      taken_age[1]  <= AGE_MAX;
      committed_age <= AGE_MAX;
    end else begin
      taken_age[0]  <= aged(taken_age[0]);
      taken_age[1]  <= aged(taken_age[1]);
      committed_age <= aged(committed_age);

      // header of the watched frame writes its entry in stage 4, stamped with
      // the tick count of stage 3
      if (test_at[DIRS_AT] && watch_at[DIRS_AT]) begin
        taken_age[stage4_side] <= AGE_W'(tick_before) + AGE_W'(tick);
      end

      // answer opens the copy's record
      if (rsp_valid) begin
        taken[answer_side] <= (watch_at[DIRS_AT+1] && !rsp_behind) ? dirs_answered & ~rsp_dup : '0;
      end

      // good end makes the taken directions final
      if (end_at[DIRS_AT]) taken[stage4_side] <= '0;
      if (commit_watch && commit_dirs != '0) begin
        if (committed_live) begin
          committed <= committed | commit_dirs;
          committed_age <= (taken_age[stage4_side] < committed_age) ? aged(
              taken_age[stage4_side]
          ) : aged(
              committed_age
          );
        end else begin
          committed     <= commit_dirs;
          committed_age <= aged(taken_age[stage4_side]);
        end
      end

      if (ev_stash_ovf) begin
        taken[0]  <= '0;
        taken[1]  <= '0;
        committed <= '0;
      end
    end
  end

  // NO LOST UPDATE
  // A copy of the watched frame answered now must find as duplicate every
  // direction a good end has made final and every direction the other
  // port's open copy took.
  always_ff @(posedge clk) begin
    if (rst_n && answer_watch) begin
      assert (((committed_live ? committed : '0) & ~rsp_dup) == '0);
      assert ((twin_dirs & ~rsp_dup) == '0);
    end
  end

  // STASH EVENTS
  wire stash_insert = u_history.u_modify.evict && !u_history.u_modify.s4_put_live_reg;
  wire stash_hit = (u_history.u_modify.test || u_history.u_modify.commit) &&
      u_history.u_modify.s4_in_stash_reg;
  wire stash_move = u_history.u_modify.move;

  logic answer_in_stash;  // the op answered now found its entry in the stash
  logic watch_moved;  // the watched source has left the stash for a way since it was committed

  always_ff @(posedge clk) begin
    answer_in_stash <= u_history.u_modify.test && u_history.u_modify.s4_in_stash_reg;
    if (!rst_n || commit_watch) watch_moved <= 1'b0;
    else if (stash_move && u_history.s4_mac_reg == watch_mac) watch_moved <= 1'b1;
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (answer_watch && committed_live && committed != '0);
      cover (answer_watch && twin_dirs != '0);
      cover (stash_insert);
      cover (stash_hit);
      cover (stash_move);
      cover (ev_stash_ovf);
      cover (answer_watch && committed_live && committed != '0 && answer_in_stash);
      cover (answer_watch && committed_live && committed != '0 && watch_moved);
    end
  end

endmodule
