// Protocol and twin-consistency assertions for crs_history.
`include "crs_defs.vh"

module crs_history_checker #(
    parameter int WAYS    = 4,
    parameter int ROWS    = 256,
    parameter int ROW_W   = 8,
    parameter int STASH   = 8,
    parameter int ENTRY_W = 273
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       tick,
    input logic [                               15:0] cfg_hist_forget,
    input logic                                       init_done,
    input logic                                       req_valid,
    input logic [                    `CRS_HOPK_W-1:0] req_kind,
    input logic                                       req_read,
    input logic [                    `CRS_PORT_W-1:0] req_port,
    input logic [                               47:0] req_mac,
    input logic [                               15:0] req_seq,
    input logic [                     `CRS_DIR_W-1:0] req_dirs,
    input logic                                       rsp_valid,
    input logic [                     `CRS_DIR_W-1:0] rsp_dup,
    input logic                                       rsp_behind,
    input logic                                       ev_behind,
    input logic                                       ev_stash_ovf,
    input logic                                       ev_twin_loss,
    // internal
    input logic                                       init_busy,
    input logic [                          ROW_W-1:0] init_row,
    input logic                                       slot_check,
    input logic [                     WAYS*ROW_W-1:0] slot_rows,
    input logic [                        ENTRY_W-1:0] slot_entry     [ 0:WAYS-1],
    input logic [                           WAYS-1:0] slot_hit,
    input logic                                       stash_hit,
    input logic [                          STASH-1:0] stash_live,
    input logic [                        ENTRY_W-1:0] stash_entry    [0:STASH-1],
    input logic [                     `CRS_STAMP_W:0] stash_now,
    input logic [                          STASH-1:0] stash_pick,
    input logic                                       stash_put_live,
    input logic [(STASH > 1 ? $clog2(STASH) : 1)-1:0] stash_put_index,
    input logic                                       move,
    input logic                                       stash_insert,
    input logic                                       stash_found,
    input logic                                       write,
    input logic [                   $clog2(WAYS)-1:0] write_way,
    input logic [                          ROW_W-1:0] write_row,
    input logic [                        ENTRY_W-1:0] write_entry,
    input logic [                           WAYS-1:0] sweep_write,
    input logic [                          ROW_W-1:0] sweep_row,
    input logic                                       sweep_step
);

  localparam int HIST_AT = `CRS_LK_HIST_AT;
  localparam int DIRS_AT = `CRS_LK_DIRS_AT;
  localparam int F_MAC = 1;
  localparam int AGE_W = 16;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int STAMP_W = `CRS_STAMP_W + 1;  // entry stamp, one bit over the tick stamp

  // REQUEST HISTORY
  logic test_at[1:HIST_AT];
  logic end_at[1:HIST_AT];
  logic commit_at[1:HIST_AT];
  logic [`CRS_PORT_W-1:0] port_at[1:HIST_AT];
  logic [47:0] mac_at[1:HIST_AT];
  logic [15:0] seq_at[1:HIST_AT];
  logic [`CRS_DIR_W-1:0] dirs_answered;  // req_dirs of the op answered now

  wire test_now = req_valid && (req_kind == `CRS_HOPK_TEST);
  wire end_now = req_valid && (req_kind == `CRS_HOPK_COMMIT || req_kind == `CRS_HOPK_CLEAR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= HIST_AT; i++) begin
        test_at[i]   <= 1'b0;
        end_at[i]    <= 1'b0;
        commit_at[i] <= 1'b0;
      end
    end else begin
      test_at[1]   <= test_now;
      end_at[1]    <= end_now;
      commit_at[1] <= req_valid && (req_kind == `CRS_HOPK_COMMIT);
      for (int i = 2; i <= HIST_AT; i++) begin
        test_at[i]   <= test_at[i-1];
        end_at[i]    <= end_at[i-1];
        commit_at[i] <= commit_at[i-1];
      end
    end
    port_at[1] <= req_port;
    mac_at[1]  <= req_mac;
    seq_at[1]  <= req_seq;
    for (int i = 2; i <= HIST_AT; i++) begin
      port_at[i] <= port_at[i-1];
      mac_at[i]  <= mac_at[i-1];
      seq_at[i]  <= seq_at[i-1];
    end
    if (test_at[DIRS_AT]) dirs_answered <= req_dirs;
  end

  // SHADOW PENDING RECORDS
  // A test opens its port's record and an end op closes it, both taken in
  // issue order at the response cycle.
  logic [1:0] open_valid;
  logic [47:0] open_mac[0:1];
  logic [15:0] open_seq[0:1];
  logic [`CRS_DIR_W-1:0] open_dirs[0:1];

  wire answer_port = port_at[HIST_AT][0];
  wire [`CRS_DIR_W-1:0] taken = dirs_answered & ~rsp_dup;
  wire                   twin_open = open_valid[!answer_port] &&
      (open_mac[!answer_port] == mac_at[HIST_AT]) && (open_seq[!answer_port] == seq_at[HIST_AT]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 2'b00;
    end else begin
      if (rsp_valid) begin
        open_valid[answer_port] <= (dirs_answered != '0) && !rsp_behind;
        open_mac[answer_port]   <= mac_at[HIST_AT];
        open_seq[answer_port]   <= seq_at[HIST_AT];
        open_dirs[answer_port]  <= rsp_behind ? '0 : taken;
      end
      if (end_at[HIST_AT]) open_valid[answer_port] <= 1'b0;
    end
  end

  // SHADOW TABLE
  // Every write is recorded when it is decided, so the shadow always holds the
  // newest value of each slot, whether or not the RAM has it yet.
  logic [ENTRY_W-1:0] shadow[0:WAYS-1][0:ROWS-1];

  always_ff @(posedge clk) begin
    for (int w = 0; w < WAYS; w++) begin
      if (init_busy) shadow[w][init_row] <= '0;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (sweep_write[w]) shadow[w][sweep_row] <= '0;
    end
    if (write) shadow[write_way][write_row] <= write_entry;
  end

  // WATCHED FRAME
  // One source and sequence at a time is followed from its header tests to
  // its good ends. A new one is picked at a header once nothing is pending
  // for the last and 64 headers have passed without it. Knowledge is dropped
  // when the entry may have aged out, at any stash overflow, and when an op on
  // the source lies 16,384 or more from the watched sequence, where the window
  // could wrap round past it.
  logic watch_valid;
  logic [47:0] watch_mac;
  logic [15:0] watch_seq;
  logic [HIST_AT:1] watch_at;
  logic [`CRS_DIR_W-1:0] watch_taken[0:1];
  logic [AGE_W-1:0] watch_taken_age[0:1];
  logic [`CRS_DIR_W-1:0] committed;
  logic [AGE_W-1:0] committed_age;
  logic [6:0] watch_quiet;  // headers since the last on the watched frame

  wire [15:0] watch_offset = req_seq - watch_seq;
  wire watch_far = watch_valid && (test_now || end_now) && (req_mac == watch_mac) &&
      (watch_offset + 16'd16384) >= 16'd32768;
  wire watch_now = watch_valid && (test_now || end_now) && (req_mac == watch_mac) &&
      (req_seq == watch_seq);
  wire stage4_port = port_at[DIRS_AT][0];
  wire committed_live = committed != '0 && committed_age < cfg_hist_forget;
  wire watch_idle = (!committed_live || watch_quiet[6]) && watch_taken[0] == '0 &&
      watch_taken[1] == '0 && watch_at == '0;
  wire answer_watch = rsp_valid && watch_at[HIST_AT];
  wire [`CRS_DIR_W-1:0] commit_dirs = (watch_taken_age[stage4_port] < cfg_hist_forget) ?
      watch_taken[stage4_port] & ~req_dirs : '0;
  wire [`CRS_DIR_W-1:0] twin_dirs = (watch_taken_age[!answer_port] < cfg_hist_forget) ?
      watch_taken[!answer_port] : '0;

  function automatic logic [AGE_W-1:0] aged(input logic [AGE_W-1:0] age);
    return (tick && age != AGE_MAX) ? age + 1'b1 : age;
  endfunction

  // An op takes its time in stage 3, so a header's entry ages from the tick
  // of its stage 3 cycle on.
  logic tick_before;

  always_ff @(posedge clk) begin
    tick_before <= tick;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || watch_far || ev_stash_ovf) begin
      watch_valid <= watch_valid && rst_n && !watch_far;
      watch_quiet <= '0;
      watch_at <= '0;
      watch_taken[0] <= '0;
      watch_taken[1] <= '0;
      committed <= '0;
      watch_taken_age[0] <= AGE_MAX;
      watch_taken_age[1] <= AGE_MAX;
      committed_age <= AGE_MAX;
    end else begin
      watch_at <= {watch_at[HIST_AT-1:1], watch_now};
      if (watch_now) watch_quiet <= '0;
      else if (test_now && !watch_quiet[6]) watch_quiet <= watch_quiet + 1'b1;
      if (test_now && (!watch_valid || watch_idle)) begin
        watch_quiet <= '0;
        committed   <= '0;
        watch_valid <= 1'b1;
        watch_mac   <= req_mac;
        watch_seq   <= req_seq;
        watch_at[1] <= 1'b1;
      end
      watch_taken_age[0] <= aged(watch_taken_age[0]);
      watch_taken_age[1] <= aged(watch_taken_age[1]);
      committed_age <= aged(committed_age);
      if (test_at[DIRS_AT] && watch_at[DIRS_AT]) begin
        watch_taken_age[stage4_port] <= AGE_W'(tick_before) + AGE_W'(tick);
      end
      if (rsp_valid) begin
        watch_taken[answer_port] <= (watch_at[HIST_AT] && !rsp_behind) ?
            dirs_answered & ~rsp_dup : '0;
      end
      if (end_at[DIRS_AT]) watch_taken[stage4_port] <= '0;
      if (end_at[DIRS_AT] && watch_at[DIRS_AT] && commit_at[DIRS_AT] && commit_dirs != '0) begin
        committed <= (committed_live ? committed : '0) | commit_dirs;
        committed_age <= (committed_live && committed_age < watch_taken_age[stage4_port]) ? aged(
            committed_age
        ) : aged(
            watch_taken_age[stage4_port]
        );
      end
    end
  end

  // PROTOCOL
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> !req_valid);

  a_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> init_done);

  a_ring_port :
  assert property (@(posedge clk) disable iff (!rst_n) test_now |-> req_port[1] == 1'b0);

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // RESPONSE TIMING
  a_rsp_at :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == test_at[HIST_AT]);

  a_behind_all :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_behind |-> &rsp_dup);

  a_behind_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_behind |-> rsp_valid && rsp_behind);

  a_sweep_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && sweep_write[write_way] &&
      write_row == sweep_row));

  // NO LOST UPDATE
  // Every op sees the newest state of each of its four candidate slots.
  for (genvar w = 0; w < WAYS; w++) begin : g_slot
    a_slot_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_check |-> slot_entry[w] == shadow[w][slot_rows[w*ROW_W+:ROW_W]]);
  end

  // TWIN CONSISTENCY
  // A twin from the other port answered while the first copy's record is open
  // must see every direction that copy took, whichever order the RAM saw them.
  a_no_lost_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && twin_open |-> (open_dirs[!answer_port] & ~rsp_dup) == '0);

  a_never_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && twin_open |-> (open_dirs[!answer_port] & taken) == '0);

  // NO LOST UPDATE FOR THE WATCHED FRAME
  // A copy answered now finds as duplicate every direction a good end has
  // made final and every direction the other port's open copy took.
  a_watch_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_watch && committed_live |-> (committed & ~rsp_dup) == '0);

  a_watch_twin :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_watch |-> (twin_dirs & ~rsp_dup) == '0);

  // ONE COPY PER SOURCE
  // Relocation and eviction move entries between the ways and the stash, and
  // a source is never live in two places.
  a_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_check |-> $onehot0(
      {slot_hit, stash_hit}
  ));

  for (genvar i = 0; i < STASH; i++) begin : g_stash_a
    for (genvar j = i + 1; j < STASH; j++) begin : g_stash_b
      a_stash_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(stash_live[i] && stash_live[j] &&
            stash_entry[i][F_MAC+:48] == stash_entry[j][F_MAC+:48]));
    end
  end

  // STASH CHOICES
  // A victim goes to a free entry while there is one, and otherwise over an
  // entry that no other has outwaited.
  localparam int F_AGE = ENTRY_W - STAMP_W;
  logic [STAMP_W-1:0] waited[0:STASH-1];

  always_comb begin
    for (int i = 0; i < STASH; i++) waited[i] = stash_now - stash_entry[i][F_AGE+:STAMP_W];
  end

  a_put_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stash_put_live |-> !stash_live[stash_put_index]);

  a_put_full :
  assert property (@(posedge clk) disable iff (!rst_n) stash_put_live |-> &stash_live);

  for (genvar i = 0; i < STASH; i++) begin : g_put_oldest
    a_put_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        stash_put_live |-> waited[i] <= waited[stash_put_index]);
  end

  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stash_pick));

  a_move_silent :
  assert property (@(posedge clk) disable iff (!rst_n) move |=> !ev_stash_ovf && !ev_twin_loss);

  // SWEEP PROGRESS
  // Relocation gives way to a sweep that has waited SWEEP_WAIT cycles, so
  // from then on the row is done within SWEEP_QUIET cycles of the last frame
  // op or table read.
  localparam int SWEEP_WAIT = 16;
  localparam int SWEEP_QUIET = 12;
  logic [11:0] sweep_waited;
  logic [7:0] frame_quiet;

  wire frame_op = req_valid && (req_kind != `CRS_HOPK_NONE || req_read);

  always_ff @(posedge clk) begin
    if (!rst_n || init_busy || sweep_step) sweep_waited <= '0;
    else if (sweep_waited != '1) sweep_waited <= sweep_waited + 1'b1;
    if (!rst_n || frame_op) frame_quiet <= '0;
    else if (frame_quiet != '1) frame_quiet <= frame_quiet + 1'b1;
  end

  a_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sweep_waited >= 12'(SWEEP_WAIT + SWEEP_QUIET) && frame_quiet >= 8'(SWEEP_QUIET)));

  // COVERAGE
  c_sweep_due :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_waited == 12'(SWEEP_WAIT + 4));

  c_watch_committed :
  cover property (@(posedge clk) disable iff (!rst_n) answer_watch && committed_live);

  c_stash_insert :
  cover property (@(posedge clk) disable iff (!rst_n) stash_insert);

  c_stash_hit :
  cover property (@(posedge clk) disable iff (!rst_n) stash_found);

  c_move :
  cover property (@(posedge clk) disable iff (!rst_n) move);

  c_twin_dup :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && twin_open && (open_dirs[!answer_port] != '0));

  c_behind :
  cover property (@(posedge clk) disable iff (!rst_n) ev_behind);

  c_stash_ovf :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stash_ovf);

  c_twin_loss :
  cover property (@(posedge clk) disable iff (!rst_n) ev_twin_loss);

endmodule

bind crs_history crs_history_checker #(
    .WAYS   (WAYS),
    .ROWS   (ROWS),
    .ROW_W  (ROW_W),
    .STASH  (STASH),
    .ENTRY_W(ENTRY_W)
) u_history_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tick           (tick),
    .cfg_hist_forget(cfg_hist_forget),
    .init_done      (init_done),
    .req_valid      (req_valid),
    .req_kind       (req_kind),
    .req_read       (req_read),
    .req_port       (req_port),
    .req_mac        (req_mac),
    .req_seq        (req_seq),
    .req_dirs       (req_dirs),
    .rsp_valid      (rsp_valid),
    .rsp_dup        (rsp_dup),
    .rsp_behind     (rsp_behind),
    .ev_behind      (ev_behind),
    .ev_stash_ovf   (ev_stash_ovf),
    .ev_twin_loss   (ev_twin_loss),
    .init_busy      (init_busy_reg),
    .init_row       (init_row_reg),
    .slot_check     (s3_valid_reg),
    .slot_rows      (s3_rows_reg),
    .slot_entry     (u_ways.slot_entry),
    .slot_hit       (u_ways.slot_hit),
    .stash_hit      (stash_hit),
    .stash_live     (u_stash.live),
    .stash_entry    (u_stash.entry_reg),
    .stash_now      (now_reg),
    .stash_pick     (u_stash.pick),
    .stash_put_live (u_stash.put_live),
    .stash_put_index(u_stash.put_index),
    .move           (u_modify.move),
    .stash_insert   (u_modify.evict && !u_modify.s4_put_live_reg),
    .stash_found    ((u_modify.test || u_modify.commit) && u_modify.s4_in_stash_reg),
    .write          (way_write),
    .write_way      (write_way),
    .write_row      (write_row),
    .write_entry    (entry_next),
    .sweep_write    (sweep_write),
    .sweep_row      (sweep_row),
    .sweep_step     (u_sweep.sweep_step)
);
