// Two lookup tables on the same inputs, each with hashed table stubs whose outputs the miter ties.
`include "crs_defs.vh"

module lookup_miter (
    input logic                       clk,
    input logic                       rst_n,
    input logic [   `CRS_STAMP_W-1:0] now,
    input logic [               15:0] own_seq,
    input logic [   `CRS_STAMP_W-1:0] cfg_node_forget,
    input logic [   `CRS_STAMP_W-1:0] cfg_proxy_forget,
    input logic                       lk1_valid,
    input logic                       lk1_header,
    input logic [    `CRS_PORT_W-1:0] lk1_port,
    input logic                       lk1_hsr,
    input logic                       lk1_good,
    input logic [               47:0] lk1_da,
    input logic [               47:0] lk1_sa,
    input logic                       lk2_valid,
    input logic                       lk2_header,
    input logic [    `CRS_PORT_W-1:0] lk2_port,
    input logic [               47:0] lk2_da,
    input logic [               47:0] lk2_sa,
    input logic                       upd_valid,
    input logic                       upd_header,
    input logic [    `CRS_PORT_W-1:0] upd_port,
    input logic                       upd_hsr,
    input logic                       upd_good,
    input logic [               47:0] upd_sa,
    input logic                       upd_ring_on,
    input logic                       upd_redbox_on,
    input logic                       upd_reboot,
    input logic                       upd_da_own,
    input logic                       upd_cls_ring,
    input logic [                1:0] ring_learn,
    input logic                       relocate_slot,
    input logic                       sup_issue,
    input logic [     `CRS_SUP_W-1:0] sup_data,
    input logic                       tbl_issue,
    input logic [     `CRS_TBL_W-1:0] tbl_table,
    input logic [`CRS_TBL_SLOT_W-1:0] tbl_slot,
    input logic                       hist_read_valid,
    input logic                       hist_read_live,
    input logic [               47:0] hist_read_mac,
    input logic [               15:0] hist_read_base,
    input logic [   `CRS_STAMP_W-1:0] hist_read_age,
    input logic [              191:0] hist_read_maps,
    input logic                       sup_walk_start,
    input logic                       sup_proxy_ready
);

  // SIDE OUTPUTS
  logic init_done[2];
  logic node_room[2];
  logic proxy_room[2];
  logic tbl_rsp_valid[2];
  logic [`CRS_TBL_DATA_W-1:0] tbl_rsp_data[2];
  logic sup_proxy_valid[2];
  logic [47:0] sup_proxy_mac[2];
  logic sup_walk_done[2];
  logic res_da_node[2];
  logic res_sa_node[2];
  logic res_da_proxy[2];
  logic res_sa_proxy[2];
  logic res_sa_provisional[2];
  logic res_learned[2];
  logic [15:0] res_proxy_seq[2];
  logic node_refused[2];
  logic proxy_refused[2];

  crs_lookup_tables u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .own_seq(own_seq),
      .cfg_node_forget(cfg_node_forget),
      .cfg_proxy_forget(cfg_proxy_forget),
      .lk1_valid(lk1_valid),
      .lk1_header(lk1_header),
      .lk1_port(lk1_port),
      .lk1_hsr(lk1_hsr),
      .lk1_good(lk1_good),
      .lk1_da(lk1_da),
      .lk1_sa(lk1_sa),
      .lk2_valid(lk2_valid),
      .lk2_header(lk2_header),
      .lk2_port(lk2_port),
      .lk2_da(lk2_da),
      .lk2_sa(lk2_sa),
      .upd_valid(upd_valid),
      .upd_header(upd_header),
      .upd_port(upd_port),
      .upd_hsr(upd_hsr),
      .upd_good(upd_good),
      .upd_sa(upd_sa),
      .upd_ring_on(upd_ring_on),
      .upd_redbox_on(upd_redbox_on),
      .upd_reboot(upd_reboot),
      .upd_da_own(upd_da_own),
      .upd_cls_ring(upd_cls_ring),
      .ring_learn(ring_learn),
      .relocate_slot(relocate_slot),
      .sup_issue(sup_issue),
      .sup_data(sup_data),
      .tbl_issue(tbl_issue),
      .tbl_table(tbl_table),
      .tbl_slot(tbl_slot),
      .hist_read_valid(hist_read_valid),
      .hist_read_live(hist_read_live),
      .hist_read_mac(hist_read_mac),
      .hist_read_base(hist_read_base),
      .hist_read_age(hist_read_age),
      .hist_read_maps(hist_read_maps),
      .sup_walk_start(sup_walk_start),
      .sup_proxy_ready(sup_proxy_ready),
      .init_done(init_done[0]),
      .node_room(node_room[0]),
      .proxy_room(proxy_room[0]),
      .tbl_rsp_valid(tbl_rsp_valid[0]),
      .tbl_rsp_data(tbl_rsp_data[0]),
      .sup_proxy_valid(sup_proxy_valid[0]),
      .sup_proxy_mac(sup_proxy_mac[0]),
      .sup_walk_done(sup_walk_done[0]),
      .res_da_node(res_da_node[0]),
      .res_sa_node(res_sa_node[0]),
      .res_da_proxy(res_da_proxy[0]),
      .res_sa_proxy(res_sa_proxy[0]),
      .res_sa_provisional(res_sa_provisional[0]),
      .res_learned(res_learned[0]),
      .res_proxy_seq(res_proxy_seq[0]),
      .node_refused(node_refused[0]),
      .proxy_refused(proxy_refused[0])
  );

  crs_lookup_tables u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .own_seq(own_seq),
      .cfg_node_forget(cfg_node_forget),
      .cfg_proxy_forget(cfg_proxy_forget),
      .lk1_valid(lk1_valid),
      .lk1_header(lk1_header),
      .lk1_port(lk1_port),
      .lk1_hsr(lk1_hsr),
      .lk1_good(lk1_good),
      .lk1_da(lk1_da),
      .lk1_sa(lk1_sa),
      .lk2_valid(lk2_valid),
      .lk2_header(lk2_header),
      .lk2_port(lk2_port),
      .lk2_da(lk2_da),
      .lk2_sa(lk2_sa),
      .upd_valid(upd_valid),
      .upd_header(upd_header),
      .upd_port(upd_port),
      .upd_hsr(upd_hsr),
      .upd_good(upd_good),
      .upd_sa(upd_sa),
      .upd_ring_on(upd_ring_on),
      .upd_redbox_on(upd_redbox_on),
      .upd_reboot(upd_reboot),
      .upd_da_own(upd_da_own),
      .upd_cls_ring(upd_cls_ring),
      .ring_learn(ring_learn),
      .relocate_slot(relocate_slot),
      .sup_issue(sup_issue),
      .sup_data(sup_data),
      .tbl_issue(tbl_issue),
      .tbl_table(tbl_table),
      .tbl_slot(tbl_slot),
      .hist_read_valid(hist_read_valid),
      .hist_read_live(hist_read_live),
      .hist_read_mac(hist_read_mac),
      .hist_read_base(hist_read_base),
      .hist_read_age(hist_read_age),
      .hist_read_maps(hist_read_maps),
      .sup_walk_start(sup_walk_start),
      .sup_proxy_ready(sup_proxy_ready),
      .init_done(init_done[1]),
      .node_room(node_room[1]),
      .proxy_room(proxy_room[1]),
      .tbl_rsp_valid(tbl_rsp_valid[1]),
      .tbl_rsp_data(tbl_rsp_data[1]),
      .sup_proxy_valid(sup_proxy_valid[1]),
      .sup_proxy_mac(sup_proxy_mac[1]),
      .sup_walk_done(sup_walk_done[1]),
      .res_da_node(res_da_node[1]),
      .res_sa_node(res_sa_node[1]),
      .res_da_proxy(res_da_proxy[1]),
      .res_sa_proxy(res_sa_proxy[1]),
      .res_sa_provisional(res_sa_provisional[1]),
      .res_learned(res_learned[1]),
      .res_proxy_seq(res_proxy_seq[1]),
      .node_refused(node_refused[1]),
      .proxy_refused(proxy_refused[1])
  );

  // SAME STATE
  // Every register of the two sides and the latches of their clock gates. A stash index taken
  // from a way hit may differ, because the tables read it only beside a stash flag.
  logic state_same;

  always_comb begin
    state_same = 1'b1;
    state_same = state_same && (u_gold.sup1_valid_reg == u_gate.sup1_valid_reg);
    state_same = state_same && (u_gold.sup2_valid_reg == u_gate.sup2_valid_reg);
    state_same = state_same && (u_gold.sup3_valid_reg == u_gate.sup3_valid_reg);
    state_same = state_same && (u_gold.sup1_port_b_reg == u_gate.sup1_port_b_reg);
    state_same = state_same && (u_gold.sup1_mac_reg == u_gate.sup1_mac_reg);
    state_same = state_same && (u_gold.sup1_redbox_reg == u_gate.sup1_redbox_reg);
    state_same = state_same && (u_gold.sup1_redbox_valid_reg == u_gate.sup1_redbox_valid_reg);
    state_same = state_same && (u_gold.sup3_port_b_reg == u_gate.sup3_port_b_reg);
    state_same = state_same && (u_gold.sup3_mac_reg == u_gate.sup3_mac_reg);
    state_same = state_same && (u_gold.sup3_redbox_reg == u_gate.sup3_redbox_reg);
    state_same = state_same && (u_gold.sup3_redbox_valid_reg == u_gate.sup3_redbox_valid_reg);
    state_same = state_same && (u_gold.u_window.tbl1_valid_reg == u_gate.u_window.tbl1_valid_reg);
    state_same = state_same && (u_gold.u_window.tbl2_valid_reg == u_gate.u_window.tbl2_valid_reg);
    state_same = state_same && (u_gold.u_window.tbl3_valid_reg == u_gate.u_window.tbl3_valid_reg);
    state_same = state_same && (u_gold.u_window.tbl1_table_reg == u_gate.u_window.tbl1_table_reg);
    state_same = state_same && (u_gold.u_window.tbl2_table_reg == u_gate.u_window.tbl2_table_reg);
    state_same = state_same && (u_gold.u_window.tbl3_table_reg == u_gate.u_window.tbl3_table_reg);
    state_same = state_same && (u_gold.u_window.tbl1_empty_reg == u_gate.u_window.tbl1_empty_reg);
    state_same = state_same && (u_gold.u_window.tbl2_empty_reg == u_gate.u_window.tbl2_empty_reg);
    state_same = state_same && (u_gold.u_window.tbl1_stash_reg == u_gate.u_window.tbl1_stash_reg);
    state_same = state_same && (u_gold.u_window.tbl2_stash_reg == u_gate.u_window.tbl2_stash_reg);
    state_same = state_same && (u_gold.u_window.tbl1_way_reg == u_gate.u_window.tbl1_way_reg);
    state_same = state_same && (u_gold.u_window.tbl2_way_reg == u_gate.u_window.tbl2_way_reg);
    state_same = state_same && (u_gold.u_window.tbl1_index_reg == u_gate.u_window.tbl1_index_reg);
    state_same = state_same && (u_gold.u_window.tbl2_index_reg == u_gate.u_window.tbl2_index_reg);
    state_same = state_same && (u_gold.u_window.tbl1_row_reg == u_gate.u_window.tbl1_row_reg);
    state_same = state_same && (u_gold.u_window.tbl3_entry_reg == u_gate.u_window.tbl3_entry_reg);
    state_same = state_same && (u_gold.upd_node_hit_reg == u_gate.upd_node_hit_reg);
    state_same = state_same && (u_gold.upd_node_free_reg == u_gate.upd_node_free_reg);
    state_same = state_same && (u_gold.upd_node_stash_reg == u_gate.upd_node_stash_reg);
    state_same = state_same && (u_gold.upd_node_way_reg == u_gate.upd_node_way_reg);
    state_same = state_same && (u_gold.upd_node_row_reg == u_gate.upd_node_row_reg);
    state_same = state_same && (u_gold.upd_node_data_reg == u_gate.upd_node_data_reg);
    state_same = state_same && (u_gold.upd_node_reuse_reg == u_gate.upd_node_reuse_reg);
    state_same = state_same && (u_gold.upd_proxy_hit_reg == u_gate.upd_proxy_hit_reg);
    state_same = state_same && (u_gold.upd_proxy_free_reg == u_gate.upd_proxy_free_reg);
    state_same = state_same && (u_gold.upd_proxy_stash_reg == u_gate.upd_proxy_stash_reg);
    state_same = state_same && (u_gold.upd_proxy_way_reg == u_gate.upd_proxy_way_reg);
    state_same = state_same && (u_gold.upd_proxy_row_reg == u_gate.upd_proxy_row_reg);
    state_same = state_same && (u_gold.upd_proxy_data_reg == u_gate.upd_proxy_data_reg);
    state_same = state_same && (u_gold.upd_proxy_reuse_reg == u_gate.upd_proxy_reuse_reg);
    state_same = state_same && (u_gold.node_live_reg == u_gate.node_live_reg);
    state_same = state_same && (u_gold.proxy_live_reg == u_gate.proxy_live_reg);
    state_same = state_same && (u_gold.pend_valid_reg == u_gate.pend_valid_reg);
    state_same = state_same && (u_gold.pend_stash_reg == u_gate.pend_stash_reg);
    state_same = state_same && (u_gold.pend_way_reg == u_gate.pend_way_reg);
    state_same = state_same && (u_gold.pend_row_reg == u_gate.pend_row_reg);
    state_same = state_same && (u_gold.pend_index_reg == u_gate.pend_index_reg);
    state_same = state_same && (u_gold.pend_mac_reg == u_gate.pend_mac_reg);
    state_same = state_same && (u_gold.pend_data_reg == u_gate.pend_data_reg);
    state_same = state_same && (u_gold.pend_marked_reg == u_gate.pend_marked_reg);
    state_same = state_same && (u_gold.tbl_rsp_valid == u_gate.tbl_rsp_valid);
    state_same = state_same && (u_gold.tbl_rsp_data == u_gate.tbl_rsp_data);
    state_same = state_same && (u_gold.res_da_node == u_gate.res_da_node);
    state_same = state_same && (u_gold.res_sa_node == u_gate.res_sa_node);
    state_same = state_same && (u_gold.res_da_proxy == u_gate.res_da_proxy);
    state_same = state_same && (u_gold.res_sa_proxy == u_gate.res_sa_proxy);
    state_same = state_same && (u_gold.res_sa_provisional == u_gate.res_sa_provisional);
    state_same = state_same && (u_gold.res_learned == u_gate.res_learned);
    state_same = state_same && (u_gold.res_proxy_seq == u_gate.res_proxy_seq);
    state_same = state_same && (u_gold.node_refused == u_gate.node_refused);
    state_same = state_same && (u_gold.proxy_refused == u_gate.proxy_refused);
    state_same = state_same && (u_gold.u_sup1_gate.u_cell.enable_latch == u_gate.u_sup1_gate.u_cell.enable_latch);
    state_same = state_same && (u_gold.u_sup3_gate.u_cell.enable_latch == u_gate.u_sup3_gate.u_cell.enable_latch);
    state_same = state_same && (u_gold.u_pend_gate.u_cell.enable_latch == u_gate.u_pend_gate.u_cell.enable_latch);
    state_same = state_same && (u_gold.u_window.u_tbl3_gate.u_cell.enable_latch == u_gate.u_window.u_tbl3_gate.u_cell.enable_latch);
    state_same = state_same && (u_gold.u_window.u_window_gate.u_cell.enable_latch == u_gate.u_window.u_window_gate.u_cell.enable_latch);
    state_same = state_same && ((u_gold.upd_node_hit_reg && !u_gold.upd_node_stash_reg) ||
        (u_gold.upd_node_index_reg == u_gate.upd_node_index_reg));
    state_same = state_same && ((u_gold.upd_proxy_hit_reg && !u_gold.upd_proxy_stash_reg) ||
        (u_gold.upd_proxy_index_reg == u_gate.upd_proxy_index_reg));
  end

  // Both sides start from one state, whatever it is.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (state_same);
    if (started) assert (state_same);

    // TABLE OUTPUTS
    // The mutant moves a stash index only after a way hit.
    assume (u_gold.u_node_table.init_done == u_gate.u_node_table.init_done);
    assume (u_gold.u_node_table.res_hit == u_gate.u_node_table.res_hit);
    assume (u_gold.u_node_table.res_free == u_gate.u_node_table.res_free);
    assume (u_gold.u_node_table.res_stash == u_gate.u_node_table.res_stash);
    assume (u_gold.u_node_table.res_way == u_gate.u_node_table.res_way);
    assume (u_gold.u_node_table.res_row == u_gate.u_node_table.res_row);
    assume (u_gold.u_node_table.res_data == u_gate.u_node_table.res_data);
    assume (u_gold.u_node_table.res_reuse == u_gate.u_node_table.res_reuse);
    assume (u_gold.u_node_table.way_data == u_gate.u_node_table.way_data);
    assume (u_gold.u_node_table.stash_data == u_gate.u_node_table.stash_data);
    assume (u_gold.u_node_table.peek_entry == u_gate.u_node_table.peek_entry);
    assume (u_gold.u_node_table.wr_room == u_gate.u_node_table.wr_room);
    assume (u_gold.u_node_table.live_drop == u_gate.u_node_table.live_drop);
    assume (u_gold.u_node_table.walk_valid == u_gate.u_node_table.walk_valid);
    assume (u_gold.u_node_table.walk_mac == u_gate.u_node_table.walk_mac);
    assume (u_gold.u_node_table.walk_done == u_gate.u_node_table.walk_done);
    assume (u_gold.u_node_table.walk_begin == u_gate.u_node_table.walk_begin);
    assume (u_gold.u_node_table.walk_mark == u_gate.u_node_table.walk_mark);
    assume ((u_gold.u_node_table.res_hit && !u_gold.u_node_table.res_stash) ||
        (u_gold.u_node_table.res_index == u_gate.u_node_table.res_index));
    assume (u_gold.u_proxy_table.init_done == u_gate.u_proxy_table.init_done);
    assume (u_gold.u_proxy_table.res_hit == u_gate.u_proxy_table.res_hit);
    assume (u_gold.u_proxy_table.res_free == u_gate.u_proxy_table.res_free);
    assume (u_gold.u_proxy_table.res_stash == u_gate.u_proxy_table.res_stash);
    assume (u_gold.u_proxy_table.res_way == u_gate.u_proxy_table.res_way);
    assume (u_gold.u_proxy_table.res_row == u_gate.u_proxy_table.res_row);
    assume (u_gold.u_proxy_table.res_data == u_gate.u_proxy_table.res_data);
    assume (u_gold.u_proxy_table.res_reuse == u_gate.u_proxy_table.res_reuse);
    assume (u_gold.u_proxy_table.way_data == u_gate.u_proxy_table.way_data);
    assume (u_gold.u_proxy_table.stash_data == u_gate.u_proxy_table.stash_data);
    assume (u_gold.u_proxy_table.peek_entry == u_gate.u_proxy_table.peek_entry);
    assume (u_gold.u_proxy_table.wr_room == u_gate.u_proxy_table.wr_room);
    assume (u_gold.u_proxy_table.live_drop == u_gate.u_proxy_table.live_drop);
    assume (u_gold.u_proxy_table.walk_valid == u_gate.u_proxy_table.walk_valid);
    assume (u_gold.u_proxy_table.walk_mac == u_gate.u_proxy_table.walk_mac);
    assume (u_gold.u_proxy_table.walk_done == u_gate.u_proxy_table.walk_done);
    assume (u_gold.u_proxy_table.walk_begin == u_gate.u_proxy_table.walk_begin);
    assume (u_gold.u_proxy_table.walk_mark == u_gate.u_proxy_table.walk_mark);
    assume ((u_gold.u_proxy_table.res_hit && !u_gold.u_proxy_table.res_stash) ||
        (u_gold.u_proxy_table.res_index == u_gate.u_proxy_table.res_index));

    // TABLE INPUTS
    // A table reads wr_index only for a stash write.
    assert (u_gold.u_node_table.lk_valid == u_gate.u_node_table.lk_valid);
    assert (u_gold.u_node_table.lk_mac == u_gate.u_node_table.lk_mac);
    assert (u_gold.u_node_table.lk_direct == u_gate.u_node_table.lk_direct);
    assert (u_gold.u_node_table.lk_row == u_gate.u_node_table.lk_row);
    assert (u_gold.u_node_table.way_fresh == u_gate.u_node_table.way_fresh);
    assert (u_gold.u_node_table.way_keep == u_gate.u_node_table.way_keep);
    assert (u_gold.u_node_table.stash_fresh == u_gate.u_node_table.stash_fresh);
    assert (u_gold.u_node_table.stash_keep == u_gate.u_node_table.stash_keep);
    assert (u_gold.u_node_table.way_age == u_gate.u_node_table.way_age);
    assert (u_gold.u_node_table.stash_age == u_gate.u_node_table.stash_age);
    assert (u_gold.u_node_table.peek_stash == u_gate.u_node_table.peek_stash);
    assert (u_gold.u_node_table.peek_way == u_gate.u_node_table.peek_way);
    assert (u_gold.u_node_table.peek_index == u_gate.u_node_table.peek_index);
    assert (u_gold.u_node_table.wr_valid == u_gate.u_node_table.wr_valid);
    assert (u_gold.u_node_table.wr_stash == u_gate.u_node_table.wr_stash);
    assert (u_gold.u_node_table.wr_way == u_gate.u_node_table.wr_way);
    assert (u_gold.u_node_table.wr_row == u_gate.u_node_table.wr_row);
    assert (u_gold.u_node_table.wr_live == u_gate.u_node_table.wr_live);
    assert (u_gold.u_node_table.wr_mac == u_gate.u_node_table.wr_mac);
    assert (u_gold.u_node_table.wr_data == u_gate.u_node_table.wr_data);
    assert (u_gold.u_node_table.relocate_slot == u_gate.u_node_table.relocate_slot);
    assert (u_gold.u_node_table.sweep_hold == u_gate.u_node_table.sweep_hold);
    assert (u_gold.u_node_table.walk_start == u_gate.u_node_table.walk_start);
    assert (u_gold.u_node_table.walk_ready == u_gate.u_node_table.walk_ready);
    assert (!(u_gold.u_node_table.wr_valid && u_gold.u_node_table.wr_stash) ||
        (u_gold.u_node_table.wr_index == u_gate.u_node_table.wr_index));
    assert (u_gold.u_proxy_table.lk_valid == u_gate.u_proxy_table.lk_valid);
    assert (u_gold.u_proxy_table.lk_mac == u_gate.u_proxy_table.lk_mac);
    assert (u_gold.u_proxy_table.lk_direct == u_gate.u_proxy_table.lk_direct);
    assert (u_gold.u_proxy_table.lk_row == u_gate.u_proxy_table.lk_row);
    assert (u_gold.u_proxy_table.way_fresh == u_gate.u_proxy_table.way_fresh);
    assert (u_gold.u_proxy_table.way_keep == u_gate.u_proxy_table.way_keep);
    assert (u_gold.u_proxy_table.stash_fresh == u_gate.u_proxy_table.stash_fresh);
    assert (u_gold.u_proxy_table.stash_keep == u_gate.u_proxy_table.stash_keep);
    assert (u_gold.u_proxy_table.way_age == u_gate.u_proxy_table.way_age);
    assert (u_gold.u_proxy_table.stash_age == u_gate.u_proxy_table.stash_age);
    assert (u_gold.u_proxy_table.peek_stash == u_gate.u_proxy_table.peek_stash);
    assert (u_gold.u_proxy_table.peek_way == u_gate.u_proxy_table.peek_way);
    assert (u_gold.u_proxy_table.peek_index == u_gate.u_proxy_table.peek_index);
    assert (u_gold.u_proxy_table.wr_valid == u_gate.u_proxy_table.wr_valid);
    assert (u_gold.u_proxy_table.wr_stash == u_gate.u_proxy_table.wr_stash);
    assert (u_gold.u_proxy_table.wr_way == u_gate.u_proxy_table.wr_way);
    assert (u_gold.u_proxy_table.wr_row == u_gate.u_proxy_table.wr_row);
    assert (u_gold.u_proxy_table.wr_live == u_gate.u_proxy_table.wr_live);
    assert (u_gold.u_proxy_table.wr_mac == u_gate.u_proxy_table.wr_mac);
    assert (u_gold.u_proxy_table.wr_data == u_gate.u_proxy_table.wr_data);
    assert (u_gold.u_proxy_table.relocate_slot == u_gate.u_proxy_table.relocate_slot);
    assert (u_gold.u_proxy_table.sweep_hold == u_gate.u_proxy_table.sweep_hold);
    assert (u_gold.u_proxy_table.walk_start == u_gate.u_proxy_table.walk_start);
    assert (u_gold.u_proxy_table.walk_ready == u_gate.u_proxy_table.walk_ready);
    assert (!(u_gold.u_proxy_table.wr_valid && u_gold.u_proxy_table.wr_stash) ||
        (u_gold.u_proxy_table.wr_index == u_gate.u_proxy_table.wr_index));

    // OUTPUTS
    assert (init_done[0] == init_done[1]);
    assert (node_room[0] == node_room[1]);
    assert (proxy_room[0] == proxy_room[1]);
    assert (tbl_rsp_valid[0] == tbl_rsp_valid[1]);
    assert (tbl_rsp_data[0] == tbl_rsp_data[1]);
    assert (sup_proxy_valid[0] == sup_proxy_valid[1]);
    assert (sup_proxy_mac[0] == sup_proxy_mac[1]);
    assert (sup_walk_done[0] == sup_walk_done[1]);
    assert (res_da_node[0] == res_da_node[1]);
    assert (res_sa_node[0] == res_sa_node[1]);
    assert (res_da_proxy[0] == res_da_proxy[1]);
    assert (res_sa_proxy[0] == res_sa_proxy[1]);
    assert (res_sa_provisional[0] == res_sa_provisional[1]);
    assert (res_learned[0] == res_learned[1]);
    assert (res_proxy_seq[0] == res_proxy_seq[1]);
    assert (node_refused[0] == node_refused[1]);
    assert (proxy_refused[0] == proxy_refused[1]);
  end

endmodule
