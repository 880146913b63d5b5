// Lookup stages 4 to 6: fixed forwarding rules, duplicate discard and the decision.
`include "crs_defs.vh"

module crs_lookup_decision (
    input wire clk,
    input wire rst_n,
    input wire st3_valid,
    input wire [`CRS_PORT_W-1:0] st3_port,
    input wire st3_header,
    input wire [15:0] st3_seq,
    input wire st3_hsr,
    input wire st3_sup,
    input wire st3_mcast,
    input wire st3_ring_on,
    input wire st3_redbox_on,
    input wire st3_reboot,
    input wire st3_da_own,
    input wire st3_sa_own,
    input wire st3_net_match,
    input wire [`CRS_DIR_W-1:0] st3_refused,
    input wire res_da_node,
    input wire res_sa_node,
    input wire res_da_proxy,
    input wire res_sa_proxy,
    input wire res_sa_provisional,
    input wire res_learned,
    input wire [15:0] res_proxy_seq,
    input wire [`CRS_NPORTS-1:0] cls_egress,
    input wire cls_host,
    input wire cls_skip_dup,
    input wire cls_drop,
    input wire cls_police,
    input wire cls_police_ok,
    input wire cls_express,
    input wire hist_rsp_valid,
    input wire [`CRS_DIR_W-1:0] hist_rsp_dup,
    input wire hist_rsp_behind,
    input wire hist_ev_twin_loss,
    input wire hist_ev_stash_ovf,
    input wire node_refused,
    input wire proxy_refused,
    input wire sup_issue,
    output wire st4_valid,
    output wire [`CRS_PORT_W-1:0] st4_port,
    output wire st4_header,
    output wire [`CRS_DIR_W-1:0] hist_req_dirs,
    output wire [15:0] own_seq,
    output wire [1:0] ring_learn,  // per ring port, SA may be learned
    output wire st5_valid,
    output wire st6_valid,
    output wire [`CRS_PORT_W-1:0] st6_port,
    output wire [`CRS_NPORTS-1:0] st6_mask,  // after duplicate discard
    output wire [`CRS_RSN_W-1:0] st6_reason,
    output wire [`CRS_NPORTS-1:0] dec_valid,
    output wire [`CRS_DEC_W-1:0] dec_data,
    output wire [`CRS_NPORTS*`CRS_LEV_W-1:0] ev_port,
    output wire [`CRS_GEV_W-1:0] ev_global
);

  localparam NPORTS = `CRS_NPORTS;
  localparam PORT_W = `CRS_PORT_W;
  localparam DIR_W = `CRS_DIR_W;
  localparam RSN_W = `CRS_RSN_W;
  localparam LEV_W = `CRS_LEV_W;
  localparam SEQ_W = 16;
  localparam L_DUP_FWD = `CRS_EV_DUP_FWD - 8;

  // STAGE 4: FORWARDING RULES
  reg  [SEQ_W-1:0] own_seq_reg;
  reg  [      1:0] ring_learn_reg;
  wire [SEQ_W-1:0] st4_seq;
  wire             st4_hsr;
  wire             st4_sup;
  wire             st4_mcast;
  wire             st4_ring_on;
  wire             st4_redbox_on;
  wire             st4_reboot;
  wire             st4_da_own;
  wire             st4_sa_own;
  wire             st4_net_match;
  wire [DIR_W-1:0] st4_refused;

  crs_lookup_stage u_stage4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (st3_valid),
      .in_port      (st3_port),
      .in_header    (st3_header),
      .in_seq       (st3_seq),
      .in_hsr       (st3_hsr),
      .in_sup       (st3_sup),
      .in_mcast     (st3_mcast),
      .in_ring_on   (st3_ring_on),
      .in_redbox_on (st3_redbox_on),
      .in_reboot    (st3_reboot),
      .in_da_own    (st3_da_own),
      .in_sa_own    (st3_sa_own),
      .in_net_match (st3_net_match),
      .in_refused   (st3_refused),
      .out_valid    (st4_valid),
      .out_port     (st4_port),
      .out_header   (st4_header),
      .out_seq      (st4_seq),
      .out_hsr      (st4_hsr),
      .out_sup      (st4_sup),
      .out_mcast    (st4_mcast),
      .out_ring_on  (st4_ring_on),
      .out_redbox_on(st4_redbox_on),
      .out_reboot   (st4_reboot),
      .out_da_own   (st4_da_own),
      .out_sa_own   (st4_sa_own),
      .out_net_match(st4_net_match),
      .out_refused  (st4_refused)
  );

  wire [ DIR_W-1:0] rule_dirs;
  wire [NPORTS-1:0] rule_mask;
  wire [ RSN_W-1:0] rule_reason;
  wire [ LEV_W-1:0] rule_ev;
  wire              rule_no_target;

  crs_lookup_rules u_rules (
      .port          (st4_port),
      .hsr           (st4_hsr),
      .sup           (st4_sup),
      .mcast         (st4_mcast),
      .net_match     (st4_net_match),
      .da_own        (st4_da_own),
      .sa_own        (st4_sa_own),
      .da_proxy      (res_da_proxy),
      .sa_proxy      (res_sa_proxy),
      .sa_provisional(res_sa_provisional),
      .da_node       (res_da_node),
      .sa_node       (res_sa_node),
      .learned       (res_learned),
      .ring_on       (st4_ring_on),
      .redbox_on     (st4_redbox_on),
      .reboot        (st4_reboot),
      .act_mask      (cls_egress),
      .act_host      (cls_host),
      .act_drop      (cls_drop),
      .act_police    (cls_police),
      .police_ok     (cls_police_ok),
      .dirs          (rule_dirs),
      .mask          (rule_mask),
      .reason        (rule_reason),
      .ev            (rule_ev),
      .no_target     (rule_no_target)
  );

  wire st4_decide = st4_valid && st4_header;
  wire st4_ring = (st4_port == `CRS_PORT_A) || (st4_port == `CRS_PORT_B);
  wire st4_test = st4_decide && st4_ring && st4_hsr && !cls_skip_dup;
  wire st4_host = st4_port == `CRS_PORT_HOST;
  wire [SEQ_W-1:0] st4_dec_seq = st4_host ? own_seq_reg :
      (st4_port == `CRS_PORT_INTER) ? res_proxy_seq : st4_seq;

  // An end-of-frame op hands the history the directions its refusing outputs gave back.
  assign hist_req_dirs = st4_test ? rule_dirs :
      (st4_valid && !st4_header && st4_ring && st4_hsr) ? st4_refused : {DIR_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      own_seq_reg    <= {SEQ_W{1'b0}};
      ring_learn_reg <= 2'b00;
    end else begin
      if (st4_decide && st4_host && (rule_mask[`CRS_PORT_A] || rule_mask[`CRS_PORT_B]))
        own_seq_reg <= own_seq_reg + 1'b1;
      if (st4_decide && st4_ring)
        ring_learn_reg[st4_port[0]] <= st4_hsr && (rule_reason != `CRS_RSN_OWN)
            && (rule_reason != `CRS_RSN_MODE);
    end
  end

  assign own_seq    = own_seq_reg;
  assign ring_learn = ring_learn_reg;

  // STAGE 5: HISTORY RESULT
  reg              st5_valid_reg;
  reg [PORT_W-1:0] st5_port_reg;
  reg              st5_test_reg;
  reg [ DIR_W-1:0] st5_dirs_reg;
  reg [NPORTS-1:0] st5_mask_reg;
  reg [ RSN_W-1:0] st5_reason_reg;
  reg [ LEV_W-1:0] st5_ev_reg;
  reg              st5_no_target_reg;
  reg [ SEQ_W-1:0] st5_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) st5_valid_reg <= 1'b0;
    else st5_valid_reg <= st4_decide;
  end

  always @(posedge clk) begin
    if (st4_decide) begin
      st5_port_reg      <= st4_port;
      st5_test_reg      <= st4_test;
      st5_dirs_reg      <= rule_dirs;
      st5_mask_reg      <= st4_ring ? {NPORTS{1'b1}} : rule_mask;
      st5_reason_reg    <= rule_reason;
      st5_ev_reg        <= rule_ev;
      st5_no_target_reg <= rule_no_target;
      st5_seq_reg       <= st4_dec_seq;
    end
  end

  // STAGE 6: DUPLICATE DISCARD
  reg              st6_valid_reg;
  reg [PORT_W-1:0] st6_port_reg;
  reg              st6_test_reg;
  reg [ DIR_W-1:0] st6_dirs_reg;
  reg [NPORTS-1:0] st6_mask_reg;
  reg [ RSN_W-1:0] st6_reason_reg;
  reg [ LEV_W-1:0] st6_ev_reg;
  reg              st6_no_target_reg;
  reg [ SEQ_W-1:0] st6_seq_reg;
  reg [ DIR_W-1:0] st6_dup_reg;
  reg              st6_behind_reg;

  always @(posedge clk) begin
    if (!rst_n) st6_valid_reg <= 1'b0;
    else st6_valid_reg <= st5_valid_reg;
  end

  always @(posedge clk) begin
    if (st5_valid_reg) begin
      st6_port_reg      <= st5_port_reg;
      st6_test_reg      <= st5_test_reg;
      st6_dirs_reg      <= st5_dirs_reg;
      st6_mask_reg      <= st5_mask_reg;
      st6_reason_reg    <= st5_reason_reg;
      st6_ev_reg        <= st5_ev_reg;
      st6_no_target_reg <= st5_no_target_reg;
      st6_seq_reg       <= st5_seq_reg;
      st6_dup_reg       <= (st5_test_reg && hist_rsp_valid) ? hist_rsp_dup : {DIR_W{1'b0}};
      st6_behind_reg    <= st5_test_reg && hist_rsp_valid && hist_rsp_behind;
    end
  end

  wire st6_ring = (st6_port_reg == `CRS_PORT_A) || (st6_port_reg == `CRS_PORT_B);
  wire st6_taken = st6_test_reg && (st6_dirs_reg != 0);
  wire st6_behind = st6_taken && st6_behind_reg;
  wire [DIR_W-1:0] st6_found = (st6_taken && !st6_behind_reg) ? (st6_dirs_reg & st6_dup_reg) :
      {DIR_W{1'b0}};
  wire [DIR_W-1:0] st6_left = st6_behind ? {DIR_W{1'b0}} : (st6_dirs_reg & ~st6_found);
  wire st6_dup = st6_taken && !st6_behind && (st6_left == 0);

  reg [NPORTS-1:0] final_mask;
  reg [RSN_W-1:0] final_reason;
  reg [LEV_W-1:0] final_ev;

  always @(*) begin
    final_mask   = st6_mask_reg;
    final_reason = st6_reason_reg;
    final_ev     = st6_ev_reg;
    if (st6_ring) begin
      final_mask                     = {NPORTS{1'b0}};
      final_mask[`CRS_PORT_HOST]     = st6_left[`CRS_DIR_HOST];
      final_mask[`CRS_PORT_INTER]    = st6_left[`CRS_DIR_INTER];
      final_mask[st6_port_reg^2'b01] = st6_left[`CRS_DIR_FWD];
      final_mask                     = final_mask & st6_mask_reg;
      final_ev[L_DUP_FWD+:DIR_W]     = st6_found;
      if (st6_behind) final_reason = `CRS_RSN_BEHIND;
      else if (st6_dup) final_reason = `CRS_RSN_DUP;
    end
  end

  // DECISION AND EVENTS
  reg [      NPORTS-1:0] dec_valid_reg;
  reg [  `CRS_DEC_W-1:0] dec_data_reg;
  reg [NPORTS*LEV_W-1:0] ev_port_reg;
  reg [  `CRS_GEV_W-1:0] ev_global_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg <= {NPORTS{1'b0}};
      ev_port_reg   <= {NPORTS * LEV_W{1'b0}};
      ev_global_reg <= {`CRS_GEV_W{1'b0}};
    end else begin
      dec_valid_reg <= {NPORTS{1'b0}};
      ev_port_reg   <= {NPORTS * LEV_W{1'b0}};
      if (st6_valid_reg) begin
        dec_valid_reg[st6_port_reg] <= 1'b1;
        ev_port_reg[st6_port_reg*LEV_W+:LEV_W] <= final_ev;
      end
      ev_global_reg[`CRS_EV_BEHIND]        <= st6_valid_reg && st6_behind;
      ev_global_reg[`CRS_EV_TWIN_LOSS]     <= hist_ev_twin_loss;
      ev_global_reg[`CRS_EV_STASH_OVF]     <= hist_ev_stash_ovf;
      ev_global_reg[`CRS_EV_NODE_REFUSED]  <= node_refused;
      ev_global_reg[`CRS_EV_PROXY_REFUSED] <= proxy_refused;
      ev_global_reg[`CRS_EV_NO_TARGET]     <= st6_valid_reg && st6_no_target_reg;
      ev_global_reg[`CRS_EV_SUP_RX]        <= sup_issue;
    end
  end

  always @(posedge clk) begin
    if (st6_valid_reg) begin
      dec_data_reg[`CRS_DEC_MASK]    <= final_mask;
      dec_data_reg[`CRS_DEC_EXPRESS] <= cls_express;
      dec_data_reg[`CRS_DEC_SEQ]     <= st6_seq_reg;
      dec_data_reg[`CRS_DEC_REASON]  <= (final_mask != 0) ? `CRS_RSN_NONE : final_reason;
    end
  end

  assign st5_valid = st5_valid_reg;
  assign st6_valid = st6_valid_reg;
  assign st6_port = st6_port_reg;
  assign st6_mask = final_mask;
  assign st6_reason = final_reason;
  assign dec_valid = dec_valid_reg;
  assign dec_data = dec_data_reg;
  assign ev_port = ev_port_reg;
  assign ev_global = ev_global_reg;

endmodule
