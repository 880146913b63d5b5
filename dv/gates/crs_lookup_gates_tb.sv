// Lookup engine netlist against the RTL lookup, from X and under random ops and register traffic.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_lookup_gates_tb;

  localparam TEST_NAME = "gates_lookup";
  localparam integer CYCLES = 20000;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 400000;
  localparam integer NPORTS = `CRS_NPORTS;
  localparam integer OP_W = `CRS_OP_W;
  localparam integer SOURCES = 600;
  localparam integer EV_W = NPORTS * `CRS_LEV_W + `CRS_GEV_W + NPORTS;
  localparam integer CONTROL_W = NPORTS + NPORTS + 2 + EV_W + `CRS_STASH_FILL_W + 1 + 1 + 1 + 1 +
      1 + 1 + 1;
  localparam integer READ_W = 2 * `CRS_KEY_W + `CRS_ACT_W + `CRS_POL_DEPTH_W + 2 * `CRS_POL_RATE_W +
      64;
  localparam integer COUNT_W = 2 * `CRS_RULE_W + 1 + `CRS_LEN_W;

  `include "crs_gates_common.svh"

  // CONFIGURATION
  reg     [                 47:0] cfg_own_mac = 48'h02_11_22_33_44_55;
  reg                             cfg_ring_on = 1'b1;
  reg                             cfg_redbox_on = 1'b1;
  reg     [                  2:0] cfg_net_id = 3'd5;
  reg     [     `CRS_STAMP_W-1:0] cfg_node_forget = 16'd60;
  reg     [     `CRS_STAMP_W-1:0] cfg_proxy_forget = 16'd60;
  reg     [     `CRS_STAMP_W-1:0] cfg_hist_forget = 16'd40;
  reg     [     `CRS_STAMP_W-1:0] cfg_reboot = 16'd2;
  reg     [       `CRS_ACT_W-1:0] cfg_default_action = `CRS_RST_DEFAULT_ACTION;
  reg                             tick = 1'b0;

  // OPS
  reg     [           NPORTS-1:0] op_valid = {NPORTS{1'b0}};
  reg     [      NPORTS*OP_W-1:0] op_data = {NPORTS * OP_W{1'b0}};

  // REGISTER SIDE
  reg                             rule_wr_valid = 1'b0;
  reg     [      `CRS_RULE_W-1:0] rule_wr_index = {`CRS_RULE_W{1'b0}};
  reg     [       `CRS_KEY_W-1:0] rule_wr_value = {`CRS_KEY_W{1'b0}};
  reg     [       `CRS_KEY_W-1:0] rule_wr_mask = {`CRS_KEY_W{1'b0}};
  reg     [       `CRS_ACT_W-1:0] rule_wr_action = {`CRS_ACT_W{1'b0}};
  reg     [      `CRS_RULE_W-1:0] rule_rd_index = {`CRS_RULE_W{1'b0}};
  reg                             pol_wr_valid = 1'b0;
  reg     [      `CRS_RULE_W-1:0] pol_wr_index = {`CRS_RULE_W{1'b0}};
  reg     [ `CRS_POL_DEPTH_W-1:0] pol_wr_sigma = {`CRS_POL_DEPTH_W{1'b0}};
  reg     [  `CRS_POL_RATE_W-1:0] pol_wr_rho = {`CRS_POL_RATE_W{1'b0}};
  reg     [  `CRS_POL_RATE_W-1:0] pol_wr_peak = {`CRS_POL_RATE_W{1'b0}};
  reg     [      `CRS_RULE_W-1:0] pol_rd_index = {`CRS_RULE_W{1'b0}};
  reg                             sup_op_valid = 1'b0;
  reg     [       `CRS_SUP_W-1:0] sup_op_data = {`CRS_SUP_W{1'b0}};
  reg                             tbl_req_valid = 1'b0;
  reg     [       `CRS_TBL_W-1:0] tbl_req_table = `CRS_TBL_NODE;
  reg     [  `CRS_TBL_SLOT_W-1:0] tbl_req_slot = {`CRS_TBL_SLOT_W{1'b0}};
  reg                             sup_walk_start = 1'b0;
  reg                             sup_proxy_ready = 1'b0;

  // OUTPUTS
  wire    [           NPORTS-1:0] rtl_op_ready;
  wire    [           NPORTS-1:0] rtl_dec_valid;
  wire    [       `CRS_DEC_W-1:0] rtl_dec_data;
  wire                            rtl_init_done;
  wire                            rtl_reboot_active;
  wire    [             EV_W-1:0] rtl_ev;
  wire    [`CRS_STASH_FILL_W-1:0] rtl_stash_fill;
  wire    [           READ_W-1:0] rtl_read;
  wire                            rtl_hit_valid;
  wire                            rtl_bytes_valid;
  wire    [          COUNT_W-1:0] rtl_count;
  wire                            rtl_sup_op_ready;
  wire                            rtl_tbl_req_ready;
  wire                            rtl_tbl_rsp_valid;
  wire    [  `CRS_TBL_DATA_W-1:0] rtl_tbl_rsp_data;
  wire                            rtl_sup_proxy_valid;
  wire    [                 47:0] rtl_sup_proxy_mac;
  wire                            rtl_sup_walk_done;

  wire    [           NPORTS-1:0] gate_op_ready;
  wire    [           NPORTS-1:0] gate_dec_valid;
  wire    [       `CRS_DEC_W-1:0] gate_dec_data;
  wire                            gate_init_done;
  wire                            gate_reboot_active;
  wire    [             EV_W-1:0] gate_ev;
  wire    [`CRS_STASH_FILL_W-1:0] gate_stash_fill;
  wire    [           READ_W-1:0] gate_read;
  wire                            gate_hit_valid;
  wire                            gate_bytes_valid;
  wire    [          COUNT_W-1:0] gate_count;
  wire                            gate_sup_op_ready;
  wire                            gate_tbl_req_ready;
  wire                            gate_tbl_rsp_valid;
  wire    [  `CRS_TBL_DATA_W-1:0] gate_tbl_rsp_data;
  wire                            gate_sup_proxy_valid;
  wire    [                 47:0] gate_sup_proxy_mac;
  wire                            gate_sup_walk_done;

  integer                         ops = 0;
  integer                         decisions = 0;
  integer                         forwarded = 0;
  integer                         events = 0;
  integer                         window_reads = 0;
  integer                         rule_hits = 0;

  // DESIGNS
  crs_lookup u_rtl (
      .clk               (clk),
      .rst_n             (rst_n),
      .tick              (tick),
      .cfg_own_mac       (cfg_own_mac),
      .cfg_ring_on       (cfg_ring_on),
      .cfg_redbox_on     (cfg_redbox_on),
      .cfg_net_id        (cfg_net_id),
      .cfg_node_forget   (cfg_node_forget),
      .cfg_proxy_forget  (cfg_proxy_forget),
      .cfg_hist_forget   (cfg_hist_forget),
      .cfg_reboot        (cfg_reboot),
      .op_valid          (op_valid),
      .op_ready          (rtl_op_ready),
      .op_data           (op_data),
      .dec_valid         (rtl_dec_valid),
      .dec_data          (rtl_dec_data),
      .init_done         (rtl_init_done),
      .reboot_active     (rtl_reboot_active),
      .ev_port           (rtl_ev[NPORTS*`CRS_LEV_W-1:0]),
      .ev_global         (rtl_ev[NPORTS*`CRS_LEV_W+:`CRS_GEV_W]),
      .hist_stash_fill   (rtl_stash_fill),
      .cfg_default_action(cfg_default_action),
      .rule_wr_valid     (rule_wr_valid),
      .rule_wr_index     (rule_wr_index),
      .rule_wr_value     (rule_wr_value),
      .rule_wr_mask      (rule_wr_mask),
      .rule_wr_action    (rule_wr_action),
      .rule_rd_index     (rule_rd_index),
      .rule_rd_value     (rtl_read[`CRS_KEY_W-1:0]),
      .rule_rd_mask      (rtl_read[2*`CRS_KEY_W-1:`CRS_KEY_W]),
      .rule_rd_action    (rtl_read[2*`CRS_KEY_W+:`CRS_ACT_W]),
      .pol_wr_valid      (pol_wr_valid),
      .pol_wr_index      (pol_wr_index),
      .pol_wr_sigma      (pol_wr_sigma),
      .pol_wr_rho        (pol_wr_rho),
      .pol_wr_peak       (pol_wr_peak),
      .pol_rd_index      (pol_rd_index),
      .pol_rd_sigma      (rtl_read[2*`CRS_KEY_W+`CRS_ACT_W+:`CRS_POL_DEPTH_W]),
      .pol_rd_rho        (rtl_read[2*`CRS_KEY_W+`CRS_ACT_W+`CRS_POL_DEPTH_W+:`CRS_POL_RATE_W]),
      .pol_rd_peak       (rtl_read[READ_W-65-:`CRS_POL_RATE_W]),
      .pol_rd_level_c    (rtl_read[READ_W-33-:32]),
      .pol_rd_level_p    (rtl_read[READ_W-1-:32]),
      .rule_hit_valid    (rtl_hit_valid),
      .rule_hit_index    (rtl_count[`CRS_RULE_W-1:0]),
      .rule_hit_policed  (rtl_count[`CRS_RULE_W]),
      .rule_bytes_valid  (rtl_bytes_valid),
      .rule_bytes_index  (rtl_count[`CRS_RULE_W+1+:`CRS_RULE_W]),
      .rule_bytes_len    (rtl_count[COUNT_W-1-:`CRS_LEN_W]),
      .ev_cls_drop       (rtl_ev[EV_W-1-:NPORTS]),
      .sup_op_valid      (sup_op_valid),
      .sup_op_ready      (rtl_sup_op_ready),
      .sup_op_data       (sup_op_data),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req_ready     (rtl_tbl_req_ready),
      .tbl_req_table     (tbl_req_table),
      .tbl_req_slot      (tbl_req_slot),
      .tbl_rsp_valid     (rtl_tbl_rsp_valid),
      .tbl_rsp_data      (rtl_tbl_rsp_data),
      .sup_walk_start    (sup_walk_start),
      .sup_proxy_valid   (rtl_sup_proxy_valid),
      .sup_proxy_mac     (rtl_sup_proxy_mac),
      .sup_proxy_ready   (sup_proxy_ready),
      .sup_walk_done     (rtl_sup_walk_done)
  );

  crs_lookup_gates u_gates (
      .clk               (clk),
      .rst_n             (rst_n),
      .tick              (tick),
      .cfg_own_mac       (cfg_own_mac),
      .cfg_ring_on       (cfg_ring_on),
      .cfg_redbox_on     (cfg_redbox_on),
      .cfg_net_id        (cfg_net_id),
      .cfg_node_forget   (cfg_node_forget),
      .cfg_proxy_forget  (cfg_proxy_forget),
      .cfg_hist_forget   (cfg_hist_forget),
      .cfg_reboot        (cfg_reboot),
      .op_valid          (op_valid),
      .op_ready          (gate_op_ready),
      .op_data           (op_data),
      .dec_valid         (gate_dec_valid),
      .dec_data          (gate_dec_data),
      .init_done         (gate_init_done),
      .reboot_active     (gate_reboot_active),
      .ev_port           (gate_ev[NPORTS*`CRS_LEV_W-1:0]),
      .ev_global         (gate_ev[NPORTS*`CRS_LEV_W+:`CRS_GEV_W]),
      .hist_stash_fill   (gate_stash_fill),
      .cfg_default_action(cfg_default_action),
      .rule_wr_valid     (rule_wr_valid),
      .rule_wr_index     (rule_wr_index),
      .rule_wr_value     (rule_wr_value),
      .rule_wr_mask      (rule_wr_mask),
      .rule_wr_action    (rule_wr_action),
      .rule_rd_index     (rule_rd_index),
      .rule_rd_value     (gate_read[`CRS_KEY_W-1:0]),
      .rule_rd_mask      (gate_read[2*`CRS_KEY_W-1:`CRS_KEY_W]),
      .rule_rd_action    (gate_read[2*`CRS_KEY_W+:`CRS_ACT_W]),
      .pol_wr_valid      (pol_wr_valid),
      .pol_wr_index      (pol_wr_index),
      .pol_wr_sigma      (pol_wr_sigma),
      .pol_wr_rho        (pol_wr_rho),
      .pol_wr_peak       (pol_wr_peak),
      .pol_rd_index      (pol_rd_index),
      .pol_rd_sigma      (gate_read[2*`CRS_KEY_W+`CRS_ACT_W+:`CRS_POL_DEPTH_W]),
      .pol_rd_rho        (gate_read[2*`CRS_KEY_W+`CRS_ACT_W+`CRS_POL_DEPTH_W+:`CRS_POL_RATE_W]),
      .pol_rd_peak       (gate_read[READ_W-65-:`CRS_POL_RATE_W]),
      .pol_rd_level_c    (gate_read[READ_W-33-:32]),
      .pol_rd_level_p    (gate_read[READ_W-1-:32]),
      .rule_hit_valid    (gate_hit_valid),
      .rule_hit_index    (gate_count[`CRS_RULE_W-1:0]),
      .rule_hit_policed  (gate_count[`CRS_RULE_W]),
      .rule_bytes_valid  (gate_bytes_valid),
      .rule_bytes_index  (gate_count[`CRS_RULE_W+1+:`CRS_RULE_W]),
      .rule_bytes_len    (gate_count[COUNT_W-1-:`CRS_LEN_W]),
      .ev_cls_drop       (gate_ev[EV_W-1-:NPORTS]),
      .sup_op_valid      (sup_op_valid),
      .sup_op_ready      (gate_sup_op_ready),
      .sup_op_data       (sup_op_data),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req_ready     (gate_tbl_req_ready),
      .tbl_req_table     (tbl_req_table),
      .tbl_req_slot      (tbl_req_slot),
      .tbl_rsp_valid     (gate_tbl_rsp_valid),
      .tbl_rsp_data      (gate_tbl_rsp_data),
      .sup_walk_start    (sup_walk_start),
      .sup_proxy_valid   (gate_sup_proxy_valid),
      .sup_proxy_mac     (gate_sup_proxy_mac),
      .sup_proxy_ready   (sup_proxy_ready),
      .sup_walk_done     (gate_sup_walk_done)
  );

  // COMPARISON
  // Control outputs, events and the rule and policer read-back must be known and equal from the
  // first cycle after reset. A decision is compared where a dec_valid is set, rule counts where
  // their valid is set, a table window while tbl_rsp_valid is set and a walk MAC while
  // sup_proxy_valid is set.
  wire [CONTROL_W-1:0] rtl_control = {
    rtl_op_ready,
    rtl_dec_valid,
    rtl_init_done,
    rtl_reboot_active,
    rtl_ev,
    rtl_stash_fill,
    rtl_hit_valid,
    rtl_bytes_valid,
    rtl_sup_op_ready,
    rtl_tbl_req_ready,
    rtl_tbl_rsp_valid,
    rtl_sup_proxy_valid,
    rtl_sup_walk_done
  };
  wire [CONTROL_W-1:0] gate_control = {
    gate_op_ready,
    gate_dec_valid,
    gate_init_done,
    gate_reboot_active,
    gate_ev,
    gate_stash_fill,
    gate_hit_valid,
    gate_bytes_valid,
    gate_sup_op_ready,
    gate_tbl_req_ready,
    gate_tbl_rsp_valid,
    gate_sup_proxy_valid,
    gate_sup_walk_done
  };

  always @(negedge clk) begin
    if (rst_n) begin
      if (^{gate_control, gate_read} === 1'bx) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: unknown control output from the netlist %b", cycle, gate_control
          );
      end else if ({gate_control, gate_read} !== {rtl_control, rtl_read}) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: control netlist %h, RTL %h, read-back %0s",
              cycle,
              gate_control,
              rtl_control,
              (gate_read === rtl_read) ? "equal" : "different"
          );
      end else if ((|rtl_dec_valid) && (gate_dec_data !== rtl_dec_data)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: decision netlist %h, RTL %h", cycle, gate_dec_data, rtl_dec_data
          );
      end else if (((rtl_hit_valid && (gate_count[`CRS_RULE_W:0] !== rtl_count[`CRS_RULE_W:0])) ||
                    (rtl_bytes_valid && (gate_count[COUNT_W-1:`CRS_RULE_W+1] !==
                                         rtl_count[COUNT_W-1:`CRS_RULE_W+1])))) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: rule count netlist %h, RTL %h", cycle, gate_count, rtl_count);
      end else if (rtl_tbl_rsp_valid && (gate_tbl_rsp_data !== rtl_tbl_rsp_data)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: window netlist %h, RTL %h",
              cycle,
              gate_tbl_rsp_data,
              rtl_tbl_rsp_data
          );
      end else if (rtl_sup_proxy_valid && (gate_sup_proxy_mac !== rtl_sup_proxy_mac)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: walk MAC netlist %h, RTL %h",
              cycle,
              gate_sup_proxy_mac,
              rtl_sup_proxy_mac
          );
      end
      if (|rtl_dec_valid) begin
        decisions = decisions + 1;
        if (rtl_dec_data[`CRS_DEC_MASK] != 0) forwarded = forwarded + 1;
      end
      if (|rtl_ev) events = events + 1;
      if (rtl_tbl_rsp_valid) window_reads = window_reads + 1;
      if (rtl_hit_valid) rule_hits = rule_hits + 1;
    end
  end

  // OP SOURCES
  // Each port alternates a header op and an end op of the same frame, as its ingress does. Ring
  // frames carry HSR tags and often repeat as twins on the other ring port.
  reg     [  OP_W-1:0] frame_op [ 0:NPORTS-1];
  reg     [NPORTS-1:0] in_frame;
  reg     [      47:0] twin_sa;
  reg     [      15:0] twin_seq;
  reg     [      15:0] next_seq [0:SOURCES-1];
  integer              source;

  function [47:0] source_mac(input integer index);
    source_mac = {24'h02_00_5E, 12'd0, index[11:0]};
  endfunction

  task new_header(input integer port);
    reg [OP_W-1:0] op;
    reg [47:0] da;
    begin
      op = {OP_W{1'b0}};
      op[`CRS_OP_KIND] = `CRS_OPK_HEADER;
      case (draw(
          4
      ))
        0: op[`CRS_OP_DA] = 48'hFF_FF_FF_FF_FF_FF;
        1: op[`CRS_OP_DA] = cfg_own_mac;
        default: op[`CRS_OP_DA] = source_mac(draw(SOURCES));
      endcase
      if ((port < 2) && (draw(2) == 0)) begin
        op[`CRS_OP_SA]  = twin_sa;
        op[`CRS_OP_SEQ] = twin_seq;
      end else begin
        source = draw(SOURCES);
        next_seq[source] = next_seq[source] + ((draw(32) == 0) ? draw(2000) : 1);
        op[`CRS_OP_SA] = (port == `CRS_PORT_HOST && draw(2) == 0) ? cfg_own_mac :
            source_mac(source);
        op[`CRS_OP_SEQ] = next_seq[source];
        twin_sa = op[`CRS_OP_SA];
        twin_seq = op[`CRS_OP_SEQ];
      end
      op[`CRS_OP_ETYPE] = (draw(8) == 0) ? 16'h88FB : 16'h0800;
      op[`CRS_OP_VLAN] = draw(4) == 0;
      op[`CRS_OP_TCI] = op[`CRS_OP_VLAN] ? $random(seed) : 16'd0;
      op[`CRS_OP_HSR] = (port < 2) && (draw(8) != 0);
      op[`CRS_OP_NETID] = (draw(16) == 0) ? draw(8) : cfg_net_id;
      op[`CRS_OP_SUP] = op[`CRS_OP_ETYPE] == 16'h88FB;
      da = op[`CRS_OP_DA];
      op[`CRS_OP_MCAST] = da[40];
      op[`CRS_OP_BCAST] = &da;
      op[`CRS_OP_LANID] = port == `CRS_PORT_B;
      frame_op[port] = op;
    end
  endtask

  task next_op(input integer port);
    begin
      if (!in_frame[port]) begin
        new_header(port);
        in_frame[port] = 1'b1;
      end else begin
        frame_op[port][`CRS_OP_KIND] = `CRS_OPK_EOF;
        frame_op[port][`CRS_OP_STATUS] = (draw(8) == 0) ? 1 + draw(3) : `CRS_ST_GOOD;
        frame_op[port][`CRS_OP_LEN] = 60 + draw(1000);
        frame_op[port][`CRS_OP_REFUSED] = (draw(8) == 0) ? draw(16) : 0;
        in_frame[port] = 1'b0;
      end
      op_data[port*OP_W+:OP_W] <= frame_op[port];
      op_valid[port] <= 1'b1;
      ops = ops + 1;
    end
  endtask

  // DRIVER
  // An offered op stays until op_ready takes it. Register traffic, supervision ops, table reads
  // and walks come at random beside the ops.
  integer port;

  task drive_inputs;
    begin
      tick <= draw(64) == 0;
      for (port = 0; port < NPORTS; port = port + 1) begin
        if (op_valid[port] && rtl_op_ready[port]) op_valid[port] <= 1'b0;
        if ((!op_valid[port] || rtl_op_ready[port]) && rtl_init_done && (draw(6) == 0))
          next_op(port);
      end

      rule_wr_valid <= draw(32) == 0;
      rule_wr_index <= draw(`CRS_RULES);
      rule_wr_value <= {$random(seed), $random(seed), $random(seed), $random(seed)};
      rule_wr_mask <= {$random(
          seed
      ), $random(
          seed
      ), $random(
          seed
      ), $random(
          seed
      )} & {$random(
          seed
      ), $random(
          seed
      ), $random(
          seed
      ), $random(
          seed
      )} & {$random(
          seed
      ), $random(
          seed
      ), $random(
          seed
      ), $random(
          seed
      )};
      rule_wr_action <= {$random(seed)} & 13'h1FF1;
      rule_rd_index <= draw(`CRS_RULES);
      pol_wr_valid <= draw(64) == 0;
      pol_wr_index <= draw(`CRS_RULES);
      pol_wr_sigma <= 1500 + draw(8000);
      pol_wr_rho <= 3000 + draw(62000);
      pol_wr_peak <= 70000 + draw(60000);
      pol_rd_index <= draw(`CRS_RULES);

      if (sup_op_valid && rtl_sup_op_ready) sup_op_valid <= 1'b0;
      else if (!sup_op_valid && draw(200) == 0) begin
        sup_op_valid <= 1'b1;
        sup_op_data <= {$random(seed), $random(seed), $random(seed), $random(seed)};
        sup_op_data[`CRS_SUP_NODE] <= source_mac(draw(SOURCES));
      end
      if (tbl_req_valid && rtl_tbl_req_ready) tbl_req_valid <= 1'b0;
      else if (!tbl_req_valid && draw(100) == 0) begin
        tbl_req_valid <= 1'b1;
        tbl_req_table <= draw(3);
        tbl_req_slot  <= draw(1 << `CRS_TBL_SLOT_W);
      end
      sup_walk_start  <= draw(3000) == 0;
      sup_proxy_ready <= draw(4) != 0;
    end
  endtask

  task restart;
    begin
      in_frame = {NPORTS{1'b0}};
      op_valid <= {NPORTS{1'b0}};
      sup_op_valid <= 1'b0;
      tbl_req_valid <= 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    release_reset();
    restart();
    for (source = 0; source < SOURCES; source = source + 1) next_seq[source] = $random(seed);
    twin_sa  = source_mac(0);
    twin_seq = 16'd0;
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    // Reset once more in mid-traffic. The ports drop their frames, as the ingress does.
    rst_n <= 1'b0;
    restart();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    cfg_hist_forget <= 16'd6;
    cfg_node_forget <= 16'd8;
    cfg_proxy_forget <= 16'd8;
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end
    restart();

    repeat (40) @(posedge clk);
    $display(
        "%0d ops, %0d decisions, %0d forwarded, %0d cycles with events, %0d rule hits, %0d window reads, %0d mismatches",
        ops, decisions, forwarded, events, rule_hits, window_reads, errors);
    finish_test(
        errors == 0 && decisions > 1000 && forwarded > 0 && rule_hits > 0 && window_reads > 0);
  end

endmodule
