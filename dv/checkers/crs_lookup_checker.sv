// Assertions bound into crs_lookup.
`include "crs_defs.vh"

module crs_lookup_checker (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             init_done,
    input logic [          `CRS_NPORTS-1:0] op_valid,
    input logic [          `CRS_NPORTS-1:0] op_ready,
    input logic [`CRS_NPORTS*`CRS_OP_W-1:0] op_data,
    input logic [          `CRS_NPORTS-1:0] dec_valid,
    input logic [          `CRS_NPORTS-1:0] dec_mask,
    input logic [           `CRS_RSN_W-1:0] dec_reason,
    input logic                             hist_req_valid,
    input logic [          `CRS_HOPK_W-1:0] hist_req_kind,
    input logic [           `CRS_DIR_W-1:0] hist_req_dirs,
    input logic [                      2:0] node_buf_count,
    input logic [                      2:0] proxy_buf_count,
    input logic [                      8:0] node_live,
    input logic [                      9:0] proxy_live,
    input logic [                      1:0] table_post_op,      // node, proxy: op write to a way
    input logic [                      1:0] table_post_move,
    input logic [                      1:0] table_post_sweep,
    input logic [                      1:0] table_stash_op,     // op write to the stash
    input logic [                      1:0] table_stash_sweep,
    input logic [                      1:0] table_live_drop,
    input logic [                      1:0] table_live_add,
    input logic                             proxy_drop_twice,   // end removal and sweep together
    input logic                             sup_op_valid,
    input logic                             sup_op_ready,
    input logic [           `CRS_SUP_W-1:0] sup_op_data,
    input logic                             tbl_req_valid,
    input logic                             tbl_req_ready,
    input logic [           `CRS_TBL_W-1:0] tbl_req_table,
    input logic [      `CRS_TBL_SLOT_W-1:0] tbl_req_slot,
    input logic                             tbl_rsp_valid,
    input logic [           `CRS_GEV_W-1:0] ev_global,
    input logic                             sup_walk_start,
    input logic                             sup_proxy_valid,
    input logic [                     47:0] sup_proxy_mac,
    input logic                             sup_proxy_ready,
    input logic                             sup_walk_done,
    input logic                             proxy_move,
    input logic [     `CRS_PROXY_ROW_W-1:0] proxy_move_row,
    input logic                             proxy_walk_busy,
    input logic                             proxy_walk_stash,
    input logic [     `CRS_PROXY_ROW_W-1:0] proxy_walk_row
);

  localparam int NPORTS = `CRS_NPORTS;
  localparam int OP_W = `CRS_OP_W;
  localparam int DEC_AT = `CRS_LK_DEC_AT;
  localparam int FAST_WAIT = 6;  // its own slot, then two other ring or interlink headers
  localparam int BUF_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [NPORTS-1:0] issue;
  logic [NPORTS-1:0] eof;
  assign issue = op_valid & op_ready;

  for (genvar p = 0; p < NPORTS; p++) begin : g_kind
    assign eof[p] = op_data[p*OP_W+`CRS_OP_KIND] == `CRS_OPK_EOF;
  end

  // ISSUE
  a_one_issue :
  assert property ($onehot0(issue));

  a_every_other_cycle :
  assert property (|issue |=> !(|issue));

  a_ready_with_valid :
  assert property ((op_ready & ~op_valid) == 0);

  a_no_issue_before_init :
  assert property (!init_done |-> op_ready == 0);

  // PER-PORT OP ORDER
  logic [NPORTS-1:0] in_frame_q;  // header issued, end of frame not yet
  logic [NPORTS-1:0][2:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= '0;
      wait_q     <= '0;
    end else begin
      for (int p = 0; p < NPORTS; p++) begin
        if (issue[p]) in_frame_q[p] <= !eof[p];
        if (op_valid[p] && !op_ready[p] && init_done) wait_q[p] <= wait_q[p] + 1'b1;
        else wait_q[p] <= '0;
      end
    end
  end

  for (genvar p = 0; p < NPORTS; p++) begin : g_port
    a_header_then_eof :
    assert property (issue[p] |-> eof[p] == in_frame_q[p]);

    a_op_held :
    assert property (op_valid[p] && !op_ready[p] |=> op_valid[p] && $stable(op_data[p*OP_W+:OP_W]));

    a_mask_not_ingress :
    assert property (dec_valid[p] |-> !dec_mask[p]);
  end

  for (genvar p = 0; p < 2; p++) begin : g_ring_wait
    a_ring_header_wait :
    assert property (op_valid[p] && !op_ready[p] && !eof[p] && init_done |-> int'(wait_q[p]) < FAST_WAIT);
  end

  // DECISION TIMING
  logic [DEC_AT-1:0][NPORTS-1:0] header_pipe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) header_pipe_q <= '0;
    else header_pipe_q <= {header_pipe_q[DEC_AT-2:0], issue & ~eof};
  end

  a_decision_at :
  assert property (dec_valid == header_pipe_q[DEC_AT-1]);

  a_reason_when_empty :
  assert property (|dec_valid |-> (dec_mask == 0) == (dec_reason != `CRS_RSN_NONE));

  // HISTORY
  // An end-of-frame op carries the directions its refusing outputs gave back.
  logic [`CRS_LK_DIRS_AT-1:0] test_pipe_q;
  logic [`CRS_LK_DIRS_AT-1:0] end_pipe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_pipe_q <= '0;
      end_pipe_q  <= '0;
    end else begin
      test_pipe_q <= {test_pipe_q[`CRS_LK_DIRS_AT-2:0], hist_req_valid && (|(issue & ~eof))};
      end_pipe_q  <= {end_pipe_q[`CRS_LK_DIRS_AT-2:0], hist_req_valid && (|(issue & eof))};
    end
  end

  a_dirs_only_for_history_op :
  assert property (hist_req_dirs != 0 |->
                   test_pipe_q[`CRS_LK_DIRS_AT-1] || end_pipe_q[`CRS_LK_DIRS_AT-1]);

  // IDLE SLOTS
  // An idle slot goes to the history as a NONE request and counts against the
  // one-request-every-other-cycle rule.
  a_history_every_other_cycle :
  assert property (hist_req_valid |=> !hist_req_valid);

  a_none_only_in_idle_slot :
  assert property (hist_req_valid && hist_req_kind == `CRS_HOPK_NONE |-> issue == 0);

  // TABLES
  a_proxy_one_drop :
  assert property (!proxy_drop_twice);

  for (genvar t = 0; t < 2; t++) begin : g_table
    a_one_way_post :
    assert property (int'(table_post_op[t]) + int'(table_post_move[t]) + int'(table_post_sweep[t]) <= 1);

    a_one_stash_write :
    assert property (int'(table_stash_op[t]) + int'(table_post_move[t]) + int'(table_stash_sweep[t]) <= 1);

    a_live_one_change :
    assert property (!(table_live_drop[t] && table_live_add[t]));
  end

  a_node_buffer :
  assert property (int'(node_buf_count) <= BUF_DEPTH);

  a_proxy_buffer :
  assert property (int'(proxy_buf_count) <= BUF_DEPTH);

  a_node_live :
  assert property (int'(node_live) <= `CRS_NODE_ENTRIES);

  a_proxy_live :
  assert property (int'(proxy_live) <= `CRS_PROXY_ENTRIES);

  // SUPERVISION OPS AND TABLE READS
  // Both take issue slots at end-of-frame priority, so they share the one
  // issue every other cycle with the frame ops.
  localparam int TBL_ANSWER_MAX = 8;  // cycles from accept to answer

  logic any_issue;
  assign any_issue = (|issue) || sup_op_ready || tbl_req_ready;

  a_side_one_issue :
  assert property ($onehot0({issue, sup_op_ready, tbl_req_ready}));

  a_side_every_other_cycle :
  assert property (any_issue |=> !any_issue);

  a_sup_ready_with_valid :
  assert property (sup_op_ready |-> sup_op_valid);

  a_sup_held :
  assert property (sup_op_valid && !sup_op_ready |=> sup_op_valid && $stable(sup_op_data));

  a_sup_rx_event :
  assert property (ev_global[`CRS_EV_SUP_RX] == $past(sup_op_valid && sup_op_ready));

  a_sup_tx_low :
  assert property (!ev_global[`CRS_EV_SUP_TX]);

  a_tbl_ready_with_valid :
  assert property (tbl_req_ready |-> tbl_req_valid);

  a_tbl_held :
  assert property (tbl_req_valid && !tbl_req_ready |=>
                   tbl_req_valid && $stable(tbl_req_table) && $stable(tbl_req_slot));

  logic       tbl_open_q;
  logic [3:0] tbl_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_open_q <= 1'b0;
      tbl_age_q  <= '0;
    end else begin
      if (tbl_req_valid && tbl_req_ready) begin
        tbl_open_q <= 1'b1;
        tbl_age_q  <= '0;
      end else if (tbl_rsp_valid) begin
        tbl_open_q <= 1'b0;
      end else if (tbl_open_q) begin
        tbl_age_q <= tbl_age_q + 1'b1;
      end
    end
  end

  a_tbl_answer_for_request :
  assert property (tbl_rsp_valid |-> tbl_open_q);

  a_tbl_answer_in_time :
  assert property (tbl_open_q |-> int'(tbl_age_q) < TBL_ANSWER_MAX);

  // PROXY WALK
  logic walk_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) walk_open_q <= 1'b0;
    else if (sup_walk_start && (!walk_open_q || sup_walk_done)) walk_open_q <= 1'b1;
    else if (sup_walk_done) walk_open_q <= 1'b0;
  end

  a_walk_valid_in_walk :
  assert property (sup_proxy_valid |-> walk_open_q);

  a_walk_held :
  assert property (sup_proxy_valid && !sup_proxy_ready |=> sup_proxy_valid && $stable(sup_proxy_mac));

  a_walk_done_in_walk :
  assert property (sup_walk_done |-> walk_open_q && !sup_proxy_valid);

  a_walk_done_pulse :
  assert property (sup_walk_done |=> !sup_walk_done);

  a_walk_moves_ahead :
  assert property (proxy_walk_busy && proxy_move |-> !proxy_walk_stash && proxy_move_row > proxy_walk_row);

  // NODE AND PROXY STASHES
  c_node_stash_write :
  cover property (table_stash_op[0]);

  c_proxy_stash_write :
  cover property (table_stash_op[1]);

  c_node_move :
  cover property (table_post_move[0]);

  c_proxy_move :
  cover property (table_post_move[1]);

endmodule

bind crs_lookup crs_lookup_checker u_lookup_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .op_valid(op_valid),
    .op_ready(op_ready),
    .op_data(op_data),
    .dec_valid(dec_valid),
    .dec_mask(dec_data[`CRS_DEC_MASK]),
    .dec_reason(dec_data[`CRS_DEC_REASON]),
    .hist_req_valid(hist_req_valid),
    .hist_req_kind(hist_req_kind),
    .hist_req_dirs(hist_req_dirs),
    .node_buf_count(u_tables.u_node_table.buf_count_reg),
    .proxy_buf_count(u_tables.u_proxy_table.buf_count_reg),
    .node_live(u_tables.node_live_reg),
    .proxy_live(u_tables.proxy_live_reg),
    .table_post_op({
      u_tables.u_proxy_table.wr_valid && !u_tables.u_proxy_table.wr_stash,
      u_tables.u_node_table.wr_valid && !u_tables.u_node_table.wr_stash
    }),
    .table_post_move({u_tables.u_proxy_table.move, u_tables.u_node_table.move}),
    .table_post_sweep({u_tables.u_proxy_table.sweep_kill, u_tables.u_node_table.sweep_kill}),
    .table_stash_op({
      u_tables.u_proxy_table.wr_valid && u_tables.u_proxy_table.wr_stash,
      u_tables.u_node_table.wr_valid && u_tables.u_node_table.wr_stash
    }),
    .table_stash_sweep({u_tables.u_proxy_table.stash_kill, u_tables.u_node_table.stash_kill}),
    .table_live_drop({
      u_tables.proxy_drop || (u_tables.proxy_end && !u_tables.upd_good), u_tables.node_drop
    }),
    .table_live_add({
      u_tables.proxy_insert && !u_tables.upd_proxy_reuse_reg,
      u_tables.node_insert && !u_tables.upd_node_reuse_reg
    }),
    .proxy_drop_twice(u_tables.proxy_drop && u_tables.proxy_end && !u_tables.upd_good),
    .sup_op_valid(sup_op_valid),
    .sup_op_ready(sup_op_ready),
    .sup_op_data(sup_op_data),
    .tbl_req_valid(tbl_req_valid),
    .tbl_req_ready(tbl_req_ready),
    .tbl_req_table(tbl_req_table),
    .tbl_req_slot(tbl_req_slot),
    .tbl_rsp_valid(tbl_rsp_valid),
    .ev_global(ev_global),
    .sup_walk_start(sup_walk_start),
    .sup_proxy_valid(sup_proxy_valid),
    .sup_proxy_mac(sup_proxy_mac),
    .sup_proxy_ready(sup_proxy_ready),
    .sup_walk_done(sup_walk_done),
    .proxy_move(u_tables.u_proxy_table.move),
    .proxy_move_row(u_tables.u_proxy_table.rd_row_reg[u_tables.u_proxy_table.move_way]),
    .proxy_walk_busy(u_tables.u_proxy_table.walk_busy_reg),
    .proxy_walk_stash(u_tables.u_proxy_table.walk_stash_reg),
    .proxy_walk_row(u_tables.u_proxy_table.walk_row_reg)
);
