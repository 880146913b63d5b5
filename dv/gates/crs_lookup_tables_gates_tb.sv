// Node and proxy table netlist against the RTL tables, from X and under random ops.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_lookup_tables_gates_tb;

  localparam TEST_NAME = "gates_lookup_tables";
  localparam integer CYCLES = 30000;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 400000;
  localparam integer NODES = 400;
  localparam integer PROXIES = 700;
  localparam integer CONTROL_W = 11;
  localparam integer RESULT_W = 6 + 16;

  `include "crs_gates_common.svh"

  // ISSUE PIPELINE
  // An op is issued at most every other cycle, as by the lookup arbiter. Its fields reach the
  // tables one, two and three cycles after issue, on the lk1, lk2 and upd inputs.
  reg                           issue_valid = 1'b0;
  reg                           issue_header = 1'b0;
  reg     [    `CRS_PORT_W-1:0] issue_port = `CRS_PORT_A;
  reg                           issue_hsr = 1'b0;
  reg                           issue_good = 1'b0;
  reg     [               47:0] issue_da = 48'd0;
  reg     [               47:0] issue_sa = 48'd0;

  reg                           lk1_valid = 1'b0;
  reg                           lk1_header = 1'b0;
  reg     [    `CRS_PORT_W-1:0] lk1_port = `CRS_PORT_A;
  reg                           lk1_hsr = 1'b0;
  reg                           lk1_good = 1'b0;
  reg     [               47:0] lk1_da = 48'd0;
  reg     [               47:0] lk1_sa = 48'd0;
  reg                           lk2_valid = 1'b0;
  reg                           lk2_header = 1'b0;
  reg     [    `CRS_PORT_W-1:0] lk2_port = `CRS_PORT_A;
  reg                           lk2_hsr = 1'b0;
  reg                           lk2_good = 1'b0;
  reg     [               47:0] lk2_da = 48'd0;
  reg     [               47:0] lk2_sa = 48'd0;
  reg                           upd_valid = 1'b0;
  reg                           upd_header = 1'b0;
  reg     [    `CRS_PORT_W-1:0] upd_port = `CRS_PORT_A;
  reg                           upd_hsr = 1'b0;
  reg                           upd_good = 1'b0;
  reg     [               47:0] upd_sa = 48'd0;
  reg                           res_due = 1'b0;

  // OTHER INPUTS
  reg     [   `CRS_STAMP_W-1:0] now = {`CRS_STAMP_W{1'b0}};
  reg     [               15:0] own_seq = 16'd0;
  reg     [   `CRS_STAMP_W-1:0] cfg_node_forget = 16'd60;
  reg     [   `CRS_STAMP_W-1:0] cfg_proxy_forget = 16'd60;
  reg                           upd_ring_on = 1'b1;
  reg                           upd_redbox_on = 1'b1;
  reg                           upd_reboot = 1'b0;
  reg                           upd_da_own = 1'b0;
  reg                           upd_cls_ring = 1'b1;
  reg     [                1:0] ring_learn = 2'b11;
  reg                           relocate_slot = 1'b0;
  reg                           sup_issue = 1'b0;
  reg     [     `CRS_SUP_W-1:0] sup_data = {`CRS_SUP_W{1'b0}};
  reg                           tbl_issue = 1'b0;
  reg     [     `CRS_TBL_W-1:0] tbl_table = `CRS_TBL_NODE;
  reg     [`CRS_TBL_SLOT_W-1:0] tbl_slot = {`CRS_TBL_SLOT_W{1'b0}};
  reg                           hist_read_valid = 1'b0;
  reg                           hist_read_live = 1'b0;
  reg     [               47:0] hist_read_mac = 48'd0;
  reg     [               15:0] hist_read_base = 16'd0;
  reg     [   `CRS_STAMP_W-1:0] hist_read_age = {`CRS_STAMP_W{1'b0}};
  reg     [              191:0] hist_read_maps = 192'd0;
  reg                           sup_walk_start = 1'b0;
  reg                           sup_proxy_ready = 1'b0;

  wire                          rtl_init_done;
  wire                          rtl_node_room;
  wire                          rtl_proxy_room;
  wire                          rtl_tbl_rsp_valid;
  wire    [`CRS_TBL_DATA_W-1:0] rtl_tbl_rsp_data;
  wire                          rtl_sup_proxy_valid;
  wire    [               47:0] rtl_sup_proxy_mac;
  wire                          rtl_sup_walk_done;
  wire    [       RESULT_W-1:0] rtl_result;
  wire                          rtl_node_refused;
  wire                          rtl_proxy_refused;

  wire                          gate_init_done;
  wire                          gate_node_room;
  wire                          gate_proxy_room;
  wire                          gate_tbl_rsp_valid;
  wire    [`CRS_TBL_DATA_W-1:0] gate_tbl_rsp_data;
  wire                          gate_sup_proxy_valid;
  wire    [               47:0] gate_sup_proxy_mac;
  wire                          gate_sup_walk_done;
  wire    [       RESULT_W-1:0] gate_result;
  wire                          gate_node_refused;
  wire                          gate_proxy_refused;

  integer                       ops = 0;
  integer                       learned = 0;
  integer                       node_hits = 0;
  integer                       refusals = 0;
  integer                       window_reads = 0;
  integer                       walk_macs = 0;
  integer                       walks_done = 0;
  integer                       node_full = 0;

  // DESIGNS
  crs_lookup_tables u_rtl (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (now),
      .own_seq           (own_seq),
      .cfg_node_forget   (cfg_node_forget),
      .cfg_proxy_forget  (cfg_proxy_forget),
      .init_done         (rtl_init_done),
      .node_room         (rtl_node_room),
      .proxy_room        (rtl_proxy_room),
      .lk1_valid         (lk1_valid),
      .lk1_header        (lk1_header),
      .lk1_port          (lk1_port),
      .lk1_hsr           (lk1_hsr),
      .lk1_good          (lk1_good),
      .lk1_da            (lk1_da),
      .lk1_sa            (lk1_sa),
      .lk2_valid         (lk2_valid),
      .lk2_header        (lk2_header),
      .lk2_port          (lk2_port),
      .lk2_da            (lk2_da),
      .lk2_sa            (lk2_sa),
      .upd_valid         (upd_valid),
      .upd_header        (upd_header),
      .upd_port          (upd_port),
      .upd_hsr           (upd_hsr),
      .upd_good          (upd_good),
      .upd_sa            (upd_sa),
      .upd_ring_on       (upd_ring_on),
      .upd_redbox_on     (upd_redbox_on),
      .upd_reboot        (upd_reboot),
      .upd_da_own        (upd_da_own),
      .upd_cls_ring      (upd_cls_ring),
      .ring_learn        (ring_learn),
      .relocate_slot     (relocate_slot),
      .sup_issue         (sup_issue),
      .sup_data          (sup_data),
      .tbl_issue         (tbl_issue),
      .tbl_table         (tbl_table),
      .tbl_slot          (tbl_slot),
      .hist_read_valid   (hist_read_valid),
      .hist_read_live    (hist_read_live),
      .hist_read_mac     (hist_read_mac),
      .hist_read_base    (hist_read_base),
      .hist_read_age     (hist_read_age),
      .hist_read_maps    (hist_read_maps),
      .tbl_rsp_valid     (rtl_tbl_rsp_valid),
      .tbl_rsp_data      (rtl_tbl_rsp_data),
      .sup_walk_start    (sup_walk_start),
      .sup_proxy_valid   (rtl_sup_proxy_valid),
      .sup_proxy_mac     (rtl_sup_proxy_mac),
      .sup_proxy_ready   (sup_proxy_ready),
      .sup_walk_done     (rtl_sup_walk_done),
      .res_da_node       (rtl_result[0]),
      .res_sa_node       (rtl_result[1]),
      .res_da_proxy      (rtl_result[2]),
      .res_sa_proxy      (rtl_result[3]),
      .res_sa_provisional(rtl_result[4]),
      .res_learned       (rtl_result[5]),
      .res_proxy_seq     (rtl_result[21:6]),
      .node_refused      (rtl_node_refused),
      .proxy_refused     (rtl_proxy_refused)
  );

  crs_lookup_tables_gates u_gates (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (now),
      .own_seq           (own_seq),
      .cfg_node_forget   (cfg_node_forget),
      .cfg_proxy_forget  (cfg_proxy_forget),
      .init_done         (gate_init_done),
      .node_room         (gate_node_room),
      .proxy_room        (gate_proxy_room),
      .lk1_valid         (lk1_valid),
      .lk1_header        (lk1_header),
      .lk1_port          (lk1_port),
      .lk1_hsr           (lk1_hsr),
      .lk1_good          (lk1_good),
      .lk1_da            (lk1_da),
      .lk1_sa            (lk1_sa),
      .lk2_valid         (lk2_valid),
      .lk2_header        (lk2_header),
      .lk2_port          (lk2_port),
      .lk2_da            (lk2_da),
      .lk2_sa            (lk2_sa),
      .upd_valid         (upd_valid),
      .upd_header        (upd_header),
      .upd_port          (upd_port),
      .upd_hsr           (upd_hsr),
      .upd_good          (upd_good),
      .upd_sa            (upd_sa),
      .upd_ring_on       (upd_ring_on),
      .upd_redbox_on     (upd_redbox_on),
      .upd_reboot        (upd_reboot),
      .upd_da_own        (upd_da_own),
      .upd_cls_ring      (upd_cls_ring),
      .ring_learn        (ring_learn),
      .relocate_slot     (relocate_slot),
      .sup_issue         (sup_issue),
      .sup_data          (sup_data),
      .tbl_issue         (tbl_issue),
      .tbl_table         (tbl_table),
      .tbl_slot          (tbl_slot),
      .hist_read_valid   (hist_read_valid),
      .hist_read_live    (hist_read_live),
      .hist_read_mac     (hist_read_mac),
      .hist_read_base    (hist_read_base),
      .hist_read_age     (hist_read_age),
      .hist_read_maps    (hist_read_maps),
      .tbl_rsp_valid     (gate_tbl_rsp_valid),
      .tbl_rsp_data      (gate_tbl_rsp_data),
      .sup_walk_start    (sup_walk_start),
      .sup_proxy_valid   (gate_sup_proxy_valid),
      .sup_proxy_mac     (gate_sup_proxy_mac),
      .sup_proxy_ready   (sup_proxy_ready),
      .sup_walk_done     (gate_sup_walk_done),
      .res_da_node       (gate_result[0]),
      .res_sa_node       (gate_result[1]),
      .res_da_proxy      (gate_result[2]),
      .res_sa_proxy      (gate_result[3]),
      .res_sa_provisional(gate_result[4]),
      .res_learned       (gate_result[5]),
      .res_proxy_seq     (gate_result[21:6]),
      .node_refused      (gate_node_refused),
      .proxy_refused     (gate_proxy_refused)
  );

  // COMPARISON
  // Control outputs must be known and equal from the first cycle after reset. Results are
  // compared in the cycle after an op's upd stage, a table window while tbl_rsp_valid is set and
  // a proxy MAC of the walk while sup_proxy_valid is set, since their registers hold no reset.
  wire [CONTROL_W-1:0] rtl_control = {
    rtl_init_done,
    rtl_node_room,
    rtl_proxy_room,
    rtl_tbl_rsp_valid,
    rtl_sup_proxy_valid,
    rtl_sup_walk_done,
    rtl_node_refused,
    rtl_proxy_refused,
    3'b000
  };
  wire [CONTROL_W-1:0] gate_control = {
    gate_init_done,
    gate_node_room,
    gate_proxy_room,
    gate_tbl_rsp_valid,
    gate_sup_proxy_valid,
    gate_sup_walk_done,
    gate_node_refused,
    gate_proxy_refused,
    3'b000
  };

  always @(negedge clk) begin
    if (rst_n) begin
      if (^gate_control === 1'bx) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: unknown control output from the netlist %b", cycle, gate_control
          );
      end else if (gate_control !== rtl_control) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: control netlist %b, RTL %b", cycle, gate_control, rtl_control);
      end else if (res_due && (gate_result !== rtl_result)) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: result netlist %h, RTL %h", cycle, gate_result, rtl_result);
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
      if (res_due) begin
        if (rtl_result[5]) learned = learned + 1;
        if (rtl_result[0]) node_hits = node_hits + 1;
      end
      if (rtl_node_refused || rtl_proxy_refused) refusals = refusals + 1;
      if (!rtl_node_room) node_full = node_full + 1;
      if (rtl_tbl_rsp_valid) window_reads = window_reads + 1;
      if (rtl_sup_proxy_valid && sup_proxy_ready) walk_macs = walk_macs + 1;
      if (rtl_sup_walk_done) walks_done = walks_done + 1;
    end
  end

  // ADDRESSES
  // Ring nodes and interlink proxies come from pools larger than the tables hold, so the node
  // table fills and refuses and the proxy table relocates through its stash.
  function [47:0] node_mac(input integer index);
    node_mac = {24'h02_4E_00, 12'd0, index[11:0]};
  endfunction

  function [47:0] proxy_mac(input integer index);
    proxy_mac = {24'h02_50_00, 12'd0, index[11:0]};
  endfunction

  function [47:0] any_mac(input integer dummy);
    begin
      case (draw(
          4
      ))
        0: any_mac = node_mac(draw(NODES));
        1: any_mac = proxy_mac(draw(PROXIES));
        2: any_mac = 48'hFF_FF_FF_FF_FF_FF;
        default: any_mac = {$random(seed), $random(seed)};
      endcase
    end
  endfunction

  // DRIVER
  integer gap = 0;
  integer window_wait = 0;

  task start_op;
    begin
      issue_valid  <= 1'b1;
      issue_header <= draw(2);
      issue_port   <= draw(4);
      issue_hsr    <= draw(4) != 0;
      issue_good   <= draw(8) != 0;
      issue_da     <= any_mac(0);
      issue_sa     <= (draw(2) == 0) ? node_mac(draw(NODES)) : proxy_mac(draw(PROXIES));
    end
  endtask

  task drive_inputs;
    begin
      // pipeline stages
      lk1_valid <= issue_valid;
      lk1_header <= issue_header;
      lk1_port <= issue_port;
      lk1_hsr <= issue_hsr;
      lk1_good <= issue_good;
      lk1_da <= issue_da;
      lk1_sa <= issue_sa;
      lk2_valid <= lk1_valid;
      lk2_header <= lk1_header;
      lk2_port <= lk1_port;
      lk2_hsr <= lk1_hsr;
      lk2_good <= lk1_good;
      lk2_da <= lk1_da;
      lk2_sa <= lk1_sa;
      upd_valid <= lk2_valid;
      upd_header <= lk2_header;
      upd_port <= lk2_port;
      upd_hsr <= lk2_hsr;
      upd_good <= lk2_good;
      upd_sa <= lk2_sa;
      res_due <= upd_valid;

      // clock and configuration
      if (draw(32) == 0) now <= now + 1'b1;
      if (draw(16) == 0) own_seq <= own_seq + 1'b1;
      upd_ring_on <= draw(16) != 0;
      upd_redbox_on <= draw(16) != 0;
      upd_reboot <= draw(32) == 0;
      upd_da_own <= draw(16) == 0;
      upd_cls_ring <= draw(4) != 0;
      ring_learn <= draw(4);
      sup_walk_start <= draw(2000) == 0;
      sup_proxy_ready <= draw(4) != 0;

      // one issue slot every other cycle
      issue_valid <= 1'b0;
      relocate_slot <= 1'b0;
      sup_issue <= 1'b0;
      tbl_issue <= 1'b0;
      hist_read_valid <= 1'b0;
      sup_data <= {$random(seed), $random(seed), $random(seed), $random(seed)};
      tbl_table <= draw(2);
      tbl_slot <= draw(1 << `CRS_TBL_SLOT_W);
      gap = gap + 1;
      window_wait = window_wait - 1;
      if (gap >= 2 && rtl_init_done) begin
        gap = 0;
        case (draw(
            16
        ))
          0: begin
            sup_issue <= 1'b1;
            sup_data[`CRS_SUP_PORT] <= draw(2);
            sup_data[`CRS_SUP_NODE] <= node_mac(draw(NODES));
          end
          1: begin
            if (window_wait <= 0) begin
              tbl_issue <= 1'b1;
              window_wait = 8;
            end
          end
          2, 3, 4: relocate_slot <= 1'b1;
          default: begin
            start_op();
            ops = ops + 1;
          end
        endcase
      end

      // A history read result arrives only while no table read is in flight.
      if (window_wait <= 0 && draw(256) == 0) begin
        hist_read_valid <= 1'b1;
        hist_read_live  <= draw(2);
        hist_read_mac   <= {$random(seed), $random(seed)};
        hist_read_base  <= $random(seed);
        hist_read_age   <= $random(seed);
        hist_read_maps  <= {6{$random(seed)}};
        window_wait = 4;
      end
    end
  endtask

  task restart;
    begin
      gap = 0;
      window_wait = 0;
      issue_valid <= 1'b0;
      lk1_valid <= 1'b0;
      lk2_valid <= 1'b0;
      upd_valid <= 1'b0;
      res_due <= 1'b0;
      relocate_slot <= 1'b0;
      sup_issue <= 1'b0;
      tbl_issue <= 1'b0;
      hist_read_valid <= 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    release_reset();
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    // Reset once more in mid-traffic, then age entries out faster.
    rst_n <= 1'b0;
    restart();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    cfg_node_forget <= 16'd8;
    cfg_proxy_forget <= 16'd8;
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end
    restart();

    repeat (40) @(posedge clk);
    $display(
        "%0d ops, %0d learned, %0d node hits, %0d refusals, %0d cycles node table full, %0d window reads, %0d walk MACs, %0d walks, %0d mismatches",
        ops, learned, node_hits, refusals, node_full, window_reads, walk_macs, walks_done, errors);
    finish_test(
        errors == 0 && learned > 0 && node_hits > 0 && refusals > 0 && window_reads > 0 &&
                walk_macs > 0 && walks_done > 0);
  end

endmodule
