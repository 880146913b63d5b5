// Lookup engine: op arbitration, table lookups and the fixed forwarding decision.
`include "crs_defs.vh"

module crs_lookup (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              tick,
    input  wire [                      47:0] cfg_own_mac,
    input  wire                              cfg_ring_on,
    input  wire                              cfg_redbox_on,
    input  wire [                       2:0] cfg_net_id,
    input  wire [          `CRS_STAMP_W-1:0] cfg_node_forget,
    input  wire [          `CRS_STAMP_W-1:0] cfg_proxy_forget,
    input  wire [          `CRS_STAMP_W-1:0] cfg_hist_forget,
    input  wire [          `CRS_STAMP_W-1:0] cfg_reboot,
    input  wire [           `CRS_NPORTS-1:0] op_valid,
    output wire [           `CRS_NPORTS-1:0] op_ready,
    input  wire [ `CRS_NPORTS*`CRS_OP_W-1:0] op_data,
    output wire [           `CRS_NPORTS-1:0] dec_valid,
    output wire [            `CRS_DEC_W-1:0] dec_data,
    output wire                              init_done,
    output wire                              reboot_active,
    output wire [`CRS_NPORTS*`CRS_LEV_W-1:0] ev_port,
    output wire [            `CRS_GEV_W-1:0] ev_global,
    output wire [     `CRS_STASH_FILL_W-1:0] hist_stash_fill,
    input  wire [            `CRS_ACT_W-1:0] cfg_default_action,
    input  wire                              rule_wr_valid,
    input  wire [           `CRS_RULE_W-1:0] rule_wr_index,
    input  wire [            `CRS_KEY_W-1:0] rule_wr_value,
    input  wire [            `CRS_KEY_W-1:0] rule_wr_mask,
    input  wire [            `CRS_ACT_W-1:0] rule_wr_action,
    input  wire [           `CRS_RULE_W-1:0] rule_rd_index,
    output wire [            `CRS_KEY_W-1:0] rule_rd_value,
    output wire [            `CRS_KEY_W-1:0] rule_rd_mask,
    output wire [            `CRS_ACT_W-1:0] rule_rd_action,
    input  wire                              pol_wr_valid,
    input  wire [           `CRS_RULE_W-1:0] pol_wr_index,
    input  wire [      `CRS_POL_DEPTH_W-1:0] pol_wr_sigma,
    input  wire [       `CRS_POL_RATE_W-1:0] pol_wr_rho,
    input  wire [       `CRS_POL_RATE_W-1:0] pol_wr_peak,
    input  wire [           `CRS_RULE_W-1:0] pol_rd_index,
    output wire [      `CRS_POL_DEPTH_W-1:0] pol_rd_sigma,
    output wire [       `CRS_POL_RATE_W-1:0] pol_rd_rho,
    output wire [       `CRS_POL_RATE_W-1:0] pol_rd_peak,
    output wire [                      31:0] pol_rd_level_c,
    output wire [                      31:0] pol_rd_level_p,
    output wire                              rule_hit_valid,
    output wire [           `CRS_RULE_W-1:0] rule_hit_index,
    output wire                              rule_hit_policed,
    output wire                              rule_bytes_valid,
    output wire [           `CRS_RULE_W-1:0] rule_bytes_index,
    output wire [            `CRS_LEN_W-1:0] rule_bytes_len,
    output wire [           `CRS_NPORTS-1:0] ev_cls_drop,
    input  wire                              sup_op_valid,
    output wire                              sup_op_ready,
    input  wire [            `CRS_SUP_W-1:0] sup_op_data,
    input  wire                              tbl_req_valid,
    output wire                              tbl_req_ready,
    input  wire [            `CRS_TBL_W-1:0] tbl_req_table,
    input  wire [       `CRS_TBL_SLOT_W-1:0] tbl_req_slot,
    output wire                              tbl_rsp_valid,
    output wire [       `CRS_TBL_DATA_W-1:0] tbl_rsp_data,
    input  wire                              sup_walk_start,
    output wire                              sup_proxy_valid,
    output wire [                      47:0] sup_proxy_mac,
    input  wire                              sup_proxy_ready,
    output wire                              sup_walk_done
);

  localparam NPORTS = `CRS_NPORTS;
  localparam OP_W = `CRS_OP_W;
  localparam PORT_W = `CRS_PORT_W;
  localparam STAMP_W = `CRS_STAMP_W;
  localparam DIR_W = `CRS_DIR_W;
  localparam RSN_W = `CRS_RSN_W;
  localparam SEQ_W = 16;

  // TIME BASE
  reg [STAMP_W-1:0] now_reg;
  reg [STAMP_W-1:0] reboot_ticks_reg;
  reg               reboot_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg          <= {STAMP_W{1'b0}};
      reboot_ticks_reg <= {STAMP_W{1'b0}};
      reboot_done_reg  <= 1'b0;
    end else begin
      if (tick) now_reg <= now_reg + 1'b1;
      if (!reboot_done_reg) begin
        if (reboot_ticks_reg >= cfg_reboot) reboot_done_reg <= 1'b1;
        else if (tick) reboot_ticks_reg <= reboot_ticks_reg + 1'b1;
      end
    end
  end

  assign reboot_active = !reboot_done_reg;

  // INIT
  wire tables_init_done;
  wire hist_init_done;
  reg  init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) init_done_reg <= 1'b0;
    else init_done_reg <= tables_init_done && hist_init_done;
  end

  assign init_done = init_done_reg;

  // ARBITRATION
  wire [NPORTS-1:0] op_eof;
  wire [NPORTS-1:0] header_allow;
  wire [NPORTS-1:0] eof_allow;
  wire [NPORTS-1:0] grant;
  wire [       1:0] side_grant;  // supervision op, table read
  wire              idle_slot;
  wire              node_room;
  wire              proxy_room;

  genvar p;
  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_op
      assign op_eof[p] = op_data[p*OP_W+`CRS_OP_KIND] == `CRS_OPK_EOF;
    end
  endgenerate

  // Ops that post table writes wait for room in the write buffer, counting the
  // one op that can still be ahead of them without having posted.
  assign header_allow[`CRS_PORT_A] = 1'b1;
  assign header_allow[`CRS_PORT_B] = 1'b1;
  assign header_allow[`CRS_PORT_INTER] = proxy_room;
  assign header_allow[`CRS_PORT_HOST] = 1'b1;
  assign eof_allow[`CRS_PORT_A] = node_room;
  assign eof_allow[`CRS_PORT_B] = node_room;
  assign eof_allow[`CRS_PORT_INTER] = proxy_room;
  assign eof_allow[`CRS_PORT_HOST] = 1'b1;

  crs_lookup_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (init_done_reg),
      .op_valid    (op_valid),
      .op_eof      (op_eof),
      .header_allow(header_allow),
      .eof_allow   (eof_allow),
      .side_valid  ({tbl_req_valid, sup_op_valid}),
      .side_allow  ({1'b1, node_room}),
      .grant       (grant),
      .side_grant  (side_grant),
      .idle_slot   (idle_slot)
  );

  assign op_ready = grant;
  assign sup_op_ready = side_grant[0];
  assign tbl_req_ready = side_grant[1];

  reg [OP_W-1:0] issue_op;
  reg [PORT_W-1:0] issue_port;
  integer k;

  always @(*) begin
    issue_op   = {OP_W{1'b0}};
    issue_port = {PORT_W{1'b0}};
    for (k = 0; k < NPORTS; k = k + 1) begin
      if (grant[k]) begin
        issue_op   = op_data[k*OP_W+:OP_W];
        issue_port = k[PORT_W-1:0];
      end
    end
  end

  wire issue = |grant;
  wire issue_header = issue_op[`CRS_OP_KIND] == `CRS_OPK_HEADER;
  wire issue_ring = (issue_port == `CRS_PORT_A) || (issue_port == `CRS_PORT_B);
  wire issue_good = issue_op[`CRS_OP_STATUS] == `CRS_ST_GOOD;

  // HISTORY
  // Idle slots go to the history as NONE requests, which it uses to relocate
  // stash entries. A history table read takes a NONE request of its own.
  wire hist_read = side_grant[1] && (tbl_req_table == `CRS_TBL_HISTORY);
  wire hist_req_valid = (issue && issue_ring && issue_op[`CRS_OP_HSR]) || idle_slot || hist_read;
  wire [`CRS_HOPK_W-1:0] hist_req_kind = (idle_slot || hist_read) ? `CRS_HOPK_NONE :
      issue_header ? `CRS_HOPK_TEST : issue_good ? `CRS_HOPK_COMMIT : `CRS_HOPK_CLEAR;
  wire [DIR_W-1:0] hist_req_dirs;
  wire hist_rsp_valid;
  wire [DIR_W-1:0] hist_rsp_dup;
  wire hist_rsp_behind;
  /* verilator lint_off UNUSEDSIGNAL */
  wire hist_ev_behind;  // counted from rsp_behind with the decision
  /* verilator lint_on UNUSEDSIGNAL */
  wire hist_ev_stash_ovf;
  wire hist_ev_twin_loss;
  wire hist_read_valid;
  wire hist_read_live;
  wire [47:0] hist_read_mac;
  wire [15:0] hist_read_base;
  wire [STAMP_W-1:0] hist_read_age;
  wire [DIR_W*64-1:0] hist_read_maps;

  crs_history #(
      .ROWS (`CRS_HIST_ROWS),
      .ROW_W(`CRS_HIST_ROW_W),
      .STASH(`CRS_STASH)
  ) u_history (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .cfg_hist_forget(cfg_hist_forget),
      .init_done      (hist_init_done),
      .req_valid      (hist_req_valid),
      .req_kind       (hist_req_kind),
      .req_port       (issue_port),
      .req_mac        (issue_op[`CRS_OP_SA]),
      .req_seq        (issue_op[`CRS_OP_SEQ]),
      .req_dirs       (hist_req_dirs),
      .req_read       (hist_read),
      .req_slot       (tbl_req_slot),
      .rsp_valid      (hist_rsp_valid),
      .rsp_dup        (hist_rsp_dup),
      .rsp_behind     (hist_rsp_behind),
      .ev_behind      (hist_ev_behind),
      .ev_stash_ovf   (hist_ev_stash_ovf),
      .ev_twin_loss   (hist_ev_twin_loss),
      .stash_fill     (hist_stash_fill),
      .read_valid     (hist_read_valid),
      .read_live      (hist_read_live),
      .read_mac       (hist_read_mac),
      .read_base      (hist_read_base),
      .read_age       (hist_read_age),
      .read_maps      (hist_read_maps)
  );

  // STAGE 1: FIRST TABLE READ
  reg              st1_valid_reg;
  reg [PORT_W-1:0] st1_port_reg;
  reg [  OP_W-1:0] st1_op_reg;
  reg              st1_ring_on_reg;
  reg              st1_redbox_on_reg;
  reg              st1_reboot_reg;

  always @(posedge clk) begin
    if (!rst_n) st1_valid_reg <= 1'b0;
    else st1_valid_reg <= issue;
  end

  // Mode and reboot are sampled at issue, so a change applies to later ops only.
  always @(posedge clk) begin
    if (issue) begin
      st1_port_reg      <= issue_port;
      st1_op_reg        <= issue_op;
      st1_ring_on_reg   <= cfg_ring_on;
      st1_redbox_on_reg <= cfg_redbox_on;
      st1_reboot_reg    <= reboot_active;
    end
  end

  // CLASSIFIER KEY
  // The key holds SA bits 39 to 0 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          47:0] st1_sa = st1_op_reg[`CRS_OP_SA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CRS_KEY_W-1:0] cls_key;
  wire                  cls_ring;  // stage 3
  wire [    NPORTS-1:0] cls_egress;  // stage 4
  wire                  cls_host;
  wire                  cls_skip_dup;
  wire                  cls_drop;
  wire                  cls_police;
  wire                  cls_police_ok;
  wire                  cls_express;  // stage 6

  assign cls_key = {
    st1_op_reg[`CRS_OP_DA],
    st1_sa[39:0],
    st1_op_reg[`CRS_OP_ETYPE],
    st1_op_reg[`CRS_OP_TCI],
    st1_port_reg,
    st1_op_reg[`CRS_OP_HSR],
    st1_op_reg[`CRS_OP_VLAN],
    st1_op_reg[`CRS_OP_SUP],
    st1_op_reg[`CRS_OP_MCAST],
    st1_op_reg[`CRS_OP_BCAST],
    st1_op_reg[`CRS_OP_LANID]
  };

  // STAGE 2: SECOND TABLE READ
  reg               st2_valid_reg;
  reg  [PORT_W-1:0] st2_port_reg;
  reg               st2_header_reg;
  reg  [      47:0] st2_da_reg;
  reg  [      47:0] st2_sa_reg;
  reg  [ SEQ_W-1:0] st2_seq_reg;
  reg               st2_hsr_reg;
  reg               st2_sup_reg;
  reg               st2_mcast_reg;
  reg               st2_good_reg;
  reg               st2_ring_on_reg;
  reg               st2_redbox_on_reg;
  reg               st2_reboot_reg;
  reg               st2_da_own_reg;
  reg               st2_sa_own_reg;
  reg               st2_net_match_reg;
  reg  [ DIR_W-1:0] st2_refused_reg;  // directions given back by refusing outputs
  wire [NPORTS-1:0] st1_refused = st1_op_reg[`CRS_OP_REFUSED];

  always @(posedge clk) begin
    if (!rst_n) st2_valid_reg <= 1'b0;
    else st2_valid_reg <= st1_valid_reg;
  end

  always @(posedge clk) begin
    if (st1_valid_reg) begin
      st2_port_reg                    <= st1_port_reg;
      st2_header_reg                  <= st1_op_reg[`CRS_OP_KIND] == `CRS_OPK_HEADER;
      st2_da_reg                      <= st1_op_reg[`CRS_OP_DA];
      st2_sa_reg                      <= st1_op_reg[`CRS_OP_SA];
      st2_seq_reg                     <= st1_op_reg[`CRS_OP_SEQ];
      st2_hsr_reg                     <= st1_op_reg[`CRS_OP_HSR];
      st2_sup_reg                     <= st1_op_reg[`CRS_OP_ETYPE] == `CRS_ETYPE_SUP;
      st2_mcast_reg                   <= st1_op_reg[`CRS_OP_MCAST];
      st2_good_reg                    <= st1_op_reg[`CRS_OP_STATUS] == `CRS_ST_GOOD;
      st2_ring_on_reg                 <= st1_ring_on_reg;
      st2_redbox_on_reg               <= st1_redbox_on_reg;
      st2_reboot_reg                  <= st1_reboot_reg;
      st2_da_own_reg                  <= st1_op_reg[`CRS_OP_DA] == cfg_own_mac;
      st2_sa_own_reg                  <= st1_op_reg[`CRS_OP_SA] == cfg_own_mac;
      st2_net_match_reg               <= st1_op_reg[`CRS_OP_NETID] == cfg_net_id;
      st2_refused_reg[`CRS_DIR_FWD]   <= st1_refused[{1'b0, ~st1_port_reg[0]}];
      st2_refused_reg[`CRS_DIR_INTER] <= st1_refused[`CRS_PORT_INTER];
      st2_refused_reg[`CRS_DIR_HOST]  <= st1_refused[`CRS_PORT_HOST];
    end
  end

  // STAGE 3: LEARNING
  wire              st3_valid;
  wire [PORT_W-1:0] st3_port;
  wire              st3_header;
  wire [ SEQ_W-1:0] st3_seq;
  wire              st3_hsr;
  wire              st3_sup;
  wire              st3_mcast;
  wire              st3_ring_on;
  wire              st3_redbox_on;
  wire              st3_reboot;
  wire              st3_da_own;
  wire              st3_sa_own;
  wire              st3_net_match;
  wire [ DIR_W-1:0] st3_refused;
  reg  [      47:0] st3_sa_reg;
  reg               st3_good_reg;

  crs_lookup_stage u_stage3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (st2_valid_reg),
      .in_port      (st2_port_reg),
      .in_header    (st2_header_reg),
      .in_seq       (st2_seq_reg),
      .in_hsr       (st2_hsr_reg),
      .in_sup       (st2_sup_reg),
      .in_mcast     (st2_mcast_reg),
      .in_ring_on   (st2_ring_on_reg),
      .in_redbox_on (st2_redbox_on_reg),
      .in_reboot    (st2_reboot_reg),
      .in_da_own    (st2_da_own_reg),
      .in_sa_own    (st2_sa_own_reg),
      .in_net_match (st2_net_match_reg),
      .in_refused   (st2_refused_reg),
      .out_valid    (st3_valid),
      .out_port     (st3_port),
      .out_header   (st3_header),
      .out_seq      (st3_seq),
      .out_hsr      (st3_hsr),
      .out_sup      (st3_sup),
      .out_mcast    (st3_mcast),
      .out_ring_on  (st3_ring_on),
      .out_redbox_on(st3_redbox_on),
      .out_reboot   (st3_reboot),
      .out_da_own   (st3_da_own),
      .out_sa_own   (st3_sa_own),
      .out_net_match(st3_net_match),
      .out_refused  (st3_refused)
  );

  always @(posedge clk) begin
    if (st2_valid_reg) begin
      st3_sa_reg   <= st2_sa_reg;
      st3_good_reg <= st2_good_reg;
    end
  end

  // TABLES
  wire [SEQ_W-1:0] own_seq;
  wire [      1:0] ring_learn;
  wire             res_da_node;
  wire             res_sa_node;
  wire             res_da_proxy;
  wire             res_sa_proxy;
  wire             res_sa_provisional;
  wire             res_learned;
  wire [SEQ_W-1:0] res_proxy_seq;
  wire             node_refused;
  wire             proxy_refused;

  crs_lookup_tables u_tables (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (now_reg),
      .own_seq           (own_seq),
      .cfg_node_forget   (cfg_node_forget),
      .cfg_proxy_forget  (cfg_proxy_forget),
      .init_done         (tables_init_done),
      .node_room         (node_room),
      .proxy_room        (proxy_room),
      .lk1_valid         (st1_valid_reg),
      .lk1_header        (st1_op_reg[`CRS_OP_KIND] == `CRS_OPK_HEADER),
      .lk1_port          (st1_port_reg),
      .lk1_hsr           (st1_op_reg[`CRS_OP_HSR]),
      .lk1_good          (st1_op_reg[`CRS_OP_STATUS] == `CRS_ST_GOOD),
      .lk1_da            (st1_op_reg[`CRS_OP_DA]),
      .lk1_sa            (st1_op_reg[`CRS_OP_SA]),
      .lk2_valid         (st2_valid_reg),
      .lk2_header        (st2_header_reg),
      .lk2_port          (st2_port_reg),
      .lk2_da            (st2_da_reg),
      .lk2_sa            (st2_sa_reg),
      .upd_valid         (st3_valid),
      .upd_header        (st3_header),
      .upd_port          (st3_port),
      .upd_hsr           (st3_hsr),
      .upd_good          (st3_good_reg),
      .upd_sa            (st3_sa_reg),
      .upd_ring_on       (st3_ring_on),
      .upd_redbox_on     (st3_redbox_on),
      .upd_reboot        (st3_reboot),
      .upd_da_own        (st3_da_own),
      .upd_cls_ring      (cls_ring),
      .ring_learn        (ring_learn),
      .relocate_slot     (idle_slot),
      .sup_issue         (side_grant[0]),
      .sup_data          (sup_op_data),
      .tbl_issue         (side_grant[1]),
      .tbl_table         (tbl_req_table),
      .tbl_slot          (tbl_req_slot),
      .hist_read_valid   (hist_read_valid),
      .hist_read_live    (hist_read_live),
      .hist_read_mac     (hist_read_mac),
      .hist_read_base    (hist_read_base),
      .hist_read_age     (hist_read_age),
      .hist_read_maps    (hist_read_maps),
      .tbl_rsp_valid     (tbl_rsp_valid),
      .tbl_rsp_data      (tbl_rsp_data),
      .sup_walk_start    (sup_walk_start),
      .sup_proxy_valid   (sup_proxy_valid),
      .sup_proxy_mac     (sup_proxy_mac),
      .sup_proxy_ready   (sup_proxy_ready),
      .sup_walk_done     (sup_walk_done),
      .res_da_node       (res_da_node),
      .res_sa_node       (res_sa_node),
      .res_da_proxy      (res_da_proxy),
      .res_sa_proxy      (res_sa_proxy),
      .res_sa_provisional(res_sa_provisional),
      .res_learned       (res_learned),
      .res_proxy_seq     (res_proxy_seq),
      .node_refused      (node_refused),
      .proxy_refused     (proxy_refused)
  );

  // STAGES 4 TO 6: RULES, DUPLICATE DISCARD AND DECISION
  wire              st4_valid;
  wire [PORT_W-1:0] st4_port;
  wire              st4_header;
  wire              st5_valid;
  wire              st6_valid;
  wire [PORT_W-1:0] st6_port;
  wire [NPORTS-1:0] st6_mask;
  wire [ RSN_W-1:0] st6_reason;

  crs_lookup_decision u_decision (
      .clk               (clk),
      .rst_n             (rst_n),
      .st3_valid         (st3_valid),
      .st3_port          (st3_port),
      .st3_header        (st3_header),
      .st3_seq           (st3_seq),
      .st3_hsr           (st3_hsr),
      .st3_sup           (st3_sup),
      .st3_mcast         (st3_mcast),
      .st3_ring_on       (st3_ring_on),
      .st3_redbox_on     (st3_redbox_on),
      .st3_reboot        (st3_reboot),
      .st3_da_own        (st3_da_own),
      .st3_sa_own        (st3_sa_own),
      .st3_net_match     (st3_net_match),
      .st3_refused       (st3_refused),
      .res_da_node       (res_da_node),
      .res_sa_node       (res_sa_node),
      .res_da_proxy      (res_da_proxy),
      .res_sa_proxy      (res_sa_proxy),
      .res_sa_provisional(res_sa_provisional),
      .res_learned       (res_learned),
      .res_proxy_seq     (res_proxy_seq),
      .cls_egress        (cls_egress),
      .cls_host          (cls_host),
      .cls_skip_dup      (cls_skip_dup),
      .cls_drop          (cls_drop),
      .cls_police        (cls_police),
      .cls_police_ok     (cls_police_ok),
      .cls_express       (cls_express),
      .hist_rsp_valid    (hist_rsp_valid),
      .hist_rsp_dup      (hist_rsp_dup),
      .hist_rsp_behind   (hist_rsp_behind),
      .hist_ev_twin_loss (hist_ev_twin_loss),
      .hist_ev_stash_ovf (hist_ev_stash_ovf),
      .node_refused      (node_refused),
      .proxy_refused     (proxy_refused),
      .sup_issue         (side_grant[0]),
      .st4_valid         (st4_valid),
      .st4_port          (st4_port),
      .st4_header        (st4_header),
      .hist_req_dirs     (hist_req_dirs),
      .own_seq           (own_seq),
      .ring_learn        (ring_learn),
      .st5_valid         (st5_valid),
      .st6_valid         (st6_valid),
      .st6_port          (st6_port),
      .st6_mask          (st6_mask),
      .st6_reason        (st6_reason),
      .dec_valid         (dec_valid),
      .dec_data          (dec_data),
      .ev_port           (ev_port),
      .ev_global         (ev_global)
  );

  // CLASSIFIER PIPELINE
  crs_lookup_classifier u_classify (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_default_action(cfg_default_action),
      .rule_wr_valid     (rule_wr_valid),
      .rule_wr_index     (rule_wr_index),
      .rule_wr_value     (rule_wr_value),
      .rule_wr_mask      (rule_wr_mask),
      .rule_wr_action    (rule_wr_action),
      .rule_rd_index     (rule_rd_index),
      .rule_rd_value     (rule_rd_value),
      .rule_rd_mask      (rule_rd_mask),
      .rule_rd_action    (rule_rd_action),
      .pol_wr_valid      (pol_wr_valid),
      .pol_wr_index      (pol_wr_index),
      .pol_wr_sigma      (pol_wr_sigma),
      .pol_wr_rho        (pol_wr_rho),
      .pol_wr_peak       (pol_wr_peak),
      .pol_rd_index      (pol_rd_index),
      .pol_rd_sigma      (pol_rd_sigma),
      .pol_rd_rho        (pol_rd_rho),
      .pol_rd_peak       (pol_rd_peak),
      .pol_rd_level_c    (pol_rd_level_c),
      .pol_rd_level_p    (pol_rd_level_p),
      .st1_key           (cls_key),
      .st1_len           (st1_op_reg[`CRS_OP_LEN]),
      .st3_valid         (st3_valid),
      .st3_ring          (cls_ring),
      .st4_valid         (st4_valid),
      .st4_header        (st4_header),
      .st4_port          (st4_port),
      .st4_egress        (cls_egress),
      .st4_host          (cls_host),
      .st4_skip_dup      (cls_skip_dup),
      .st4_drop          (cls_drop),
      .st4_police        (cls_police),
      .st4_police_ok     (cls_police_ok),
      .st5_valid         (st5_valid),
      .st6_valid         (st6_valid),
      .st6_port          (st6_port),
      .st6_mask          (st6_mask),
      .st6_reason        (st6_reason),
      .st6_express       (cls_express),
      .rule_hit_valid    (rule_hit_valid),
      .rule_hit_index    (rule_hit_index),
      .rule_hit_policed  (rule_hit_policed),
      .rule_bytes_valid  (rule_bytes_valid),
      .rule_bytes_index  (rule_bytes_index),
      .rule_bytes_len    (rule_bytes_len),
      .ev_cls_drop       (ev_cls_drop)
  );

endmodule
