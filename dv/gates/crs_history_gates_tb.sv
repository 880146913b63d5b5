// History table netlist against the RTL history, from X and under random ops.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_history_gates_tb;

  localparam TEST_NAME = "gates_history";
  localparam integer CYCLES = 30000;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 400000;
  localparam integer SOURCES = 1500;
  localparam integer MAP_W = 3 * 64;
  localparam integer CONTROL_W = 1 + 1 + 3 + `CRS_STASH_FILL_W + 1;
  localparam integer READ_W = 1 + 48 + 16 + `CRS_STAMP_W + MAP_W;

  `include "crs_gates_common.svh"

  reg                             tick = 1'b0;
  reg     [                 15:0] cfg_hist_forget = 16'd400;
  reg                             req_valid = 1'b0;
  reg     [      `CRS_HOPK_W-1:0] req_kind = `CRS_HOPK_NONE;
  reg     [      `CRS_PORT_W-1:0] req_port = `CRS_PORT_A;
  reg     [                 47:0] req_mac = 48'd0;
  reg     [                 15:0] req_seq = 16'd0;
  reg     [       `CRS_DIR_W-1:0] req_dirs = {`CRS_DIR_W{1'b0}};
  reg                             req_read = 1'b0;
  reg     [  `CRS_TBL_SLOT_W-1:0] req_slot = {`CRS_TBL_SLOT_W{1'b0}};

  wire                            rtl_init_done;
  wire                            rtl_rsp_valid;
  wire    [       `CRS_DIR_W-1:0] rtl_rsp_dup;
  wire                            rtl_rsp_behind;
  wire                            rtl_ev_behind;
  wire                            rtl_ev_stash_ovf;
  wire                            rtl_ev_twin_loss;
  wire    [`CRS_STASH_FILL_W-1:0] rtl_stash_fill;
  wire                            rtl_read_valid;
  wire                            rtl_read_live;
  wire    [                 47:0] rtl_read_mac;
  wire    [                 15:0] rtl_read_base;
  wire    [     `CRS_STAMP_W-1:0] rtl_read_age;
  wire    [            MAP_W-1:0] rtl_read_maps;

  wire                            gate_init_done;
  wire                            gate_rsp_valid;
  wire    [       `CRS_DIR_W-1:0] gate_rsp_dup;
  wire                            gate_rsp_behind;
  wire                            gate_ev_behind;
  wire                            gate_ev_stash_ovf;
  wire                            gate_ev_twin_loss;
  wire    [`CRS_STASH_FILL_W-1:0] gate_stash_fill;
  wire                            gate_read_valid;
  wire                            gate_read_live;
  wire    [                 47:0] gate_read_mac;
  wire    [                 15:0] gate_read_base;
  wire    [     `CRS_STAMP_W-1:0] gate_read_age;
  wire    [            MAP_W-1:0] gate_read_maps;

  integer                         ops = 0;
  integer                         answers = 0;
  integer                         duplicates = 0;
  integer                         behind = 0;
  integer                         overflows = 0;
  integer                         losses = 0;
  integer                         slot_reads = 0;
  integer                         live_reads = 0;
  integer                         stash_peak = 0;

  // DESIGNS
  crs_history u_rtl (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .cfg_hist_forget(cfg_hist_forget),
      .init_done      (rtl_init_done),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_port       (req_port),
      .req_mac        (req_mac),
      .req_seq        (req_seq),
      .req_dirs       (req_dirs),
      .req_read       (req_read),
      .req_slot       (req_slot),
      .rsp_valid      (rtl_rsp_valid),
      .rsp_dup        (rtl_rsp_dup),
      .rsp_behind     (rtl_rsp_behind),
      .ev_behind      (rtl_ev_behind),
      .ev_stash_ovf   (rtl_ev_stash_ovf),
      .ev_twin_loss   (rtl_ev_twin_loss),
      .stash_fill     (rtl_stash_fill),
      .read_valid     (rtl_read_valid),
      .read_live      (rtl_read_live),
      .read_mac       (rtl_read_mac),
      .read_base      (rtl_read_base),
      .read_age       (rtl_read_age),
      .read_maps      (rtl_read_maps)
  );

  crs_history_gates u_gates (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .cfg_hist_forget(cfg_hist_forget),
      .init_done      (gate_init_done),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_port       (req_port),
      .req_mac        (req_mac),
      .req_seq        (req_seq),
      .req_dirs       (req_dirs),
      .req_read       (req_read),
      .req_slot       (req_slot),
      .rsp_valid      (gate_rsp_valid),
      .rsp_dup        (gate_rsp_dup),
      .rsp_behind     (gate_rsp_behind),
      .ev_behind      (gate_ev_behind),
      .ev_stash_ovf   (gate_ev_stash_ovf),
      .ev_twin_loss   (gate_ev_twin_loss),
      .stash_fill     (gate_stash_fill),
      .read_valid     (gate_read_valid),
      .read_live      (gate_read_live),
      .read_mac       (gate_read_mac),
      .read_base      (gate_read_base),
      .read_age       (gate_read_age),
      .read_maps      (gate_read_maps)
  );

  // COMPARISON
  // Control outputs must be known and equal from the first cycle after reset. An answer is
  // compared while rsp_valid is set and a slot read while read_valid is set.
  wire [CONTROL_W-1:0] rtl_control = {
    rtl_init_done,
    rtl_rsp_valid,
    rtl_ev_behind,
    rtl_ev_stash_ovf,
    rtl_ev_twin_loss,
    rtl_stash_fill,
    rtl_read_valid
  };
  wire [CONTROL_W-1:0] gate_control = {
    gate_init_done,
    gate_rsp_valid,
    gate_ev_behind,
    gate_ev_stash_ovf,
    gate_ev_twin_loss,
    gate_stash_fill,
    gate_read_valid
  };
  wire [READ_W-1:0] rtl_read = {
    rtl_read_live, rtl_read_mac, rtl_read_base, rtl_read_age, rtl_read_maps
  };
  wire [READ_W-1:0] gate_read = {
    gate_read_live, gate_read_mac, gate_read_base, gate_read_age, gate_read_maps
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
      end else if (rtl_rsp_valid && ({gate_rsp_dup, gate_rsp_behind} !== {rtl_rsp_dup, rtl_rsp_behind})) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: answer netlist %b %b, RTL %b %b",
              cycle,
              gate_rsp_dup,
              gate_rsp_behind,
              rtl_rsp_dup,
              rtl_rsp_behind
          );
      end else if (rtl_read_valid && (gate_read !== rtl_read)) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: slot read netlist %h, RTL %h", cycle, gate_read, rtl_read);
      end
      if (rtl_rsp_valid) begin
        answers = answers + 1;
        if (rtl_rsp_dup != 0) duplicates = duplicates + 1;
        if (rtl_rsp_behind) behind = behind + 1;
      end
      if (rtl_ev_stash_ovf) overflows = overflows + 1;
      if (rtl_ev_twin_loss) losses = losses + 1;
      if (rtl_read_valid) begin
        slot_reads = slot_reads + 1;
        if (rtl_read_live) live_reads = live_reads + 1;
      end
      if (rtl_stash_fill > stash_peak) stash_peak = rtl_stash_fill;
    end
  end

  // SOURCES
  // More sources than the table holds, each with its own sequence counter. Twins come from the
  // other ring port a few ops later, and now and then a sequence jumps far ahead or behind.
  reg     [15:0] next_seq                              [0:SOURCES-1];
  reg     [ 1:0] busy;  // pending record per ring port
  reg     [47:0] frame_mac                             [        0:1];
  reg     [15:0] frame_seq                             [        0:1];
  reg     [47:0] twin_mac;
  reg     [15:0] twin_seq;
  reg            twin_ready = 1'b0;
  integer        source;

  task next_op;
    reg [1:0] port;
    integer jump;
    begin
      req_read <= 1'b0;
      req_dirs <= draw(8);
      port = draw(2);
      req_port <= port;
      if (busy[port]) begin
        req_kind <= (draw(8) == 0) ? `CRS_HOPK_CLEAR : `CRS_HOPK_COMMIT;
        req_mac  <= frame_mac[port];
        req_seq  <= frame_seq[port];
        busy[port] = 1'b0;
      end else begin
        req_kind <= `CRS_HOPK_TEST;
        busy[port] = 1'b1;
        if (twin_ready && draw(2) == 0) begin
          req_mac <= twin_mac;
          req_seq <= twin_seq;
          twin_ready = 1'b0;
        end else begin
          source = draw(SOURCES);
          jump   = draw(16);
          case (jump)
            0: next_seq[source] = next_seq[source] + 16'd100 + draw(30000);
            1: next_seq[source] = next_seq[source] - 16'd1 - draw(80);
            2: next_seq[source] = next_seq[source] - 16'd33000 - draw(1000);
            default: next_seq[source] = next_seq[source] + 16'd1;
          endcase
          twin_mac   = {24'h02_00_5E, 12'd0, source[11:0]};
          twin_seq   = next_seq[source];
          twin_ready = 1'b1;
          req_mac <= twin_mac;
          req_seq <= twin_seq;
        end
        frame_mac[port] = twin_mac;
        frame_seq[port] = twin_seq;
      end
    end
  endtask

  // REQUEST DRIVER
  // An op goes at most every other cycle. A free slot carries a NONE that relocates a stash
  // entry or, with req_read, reads a slot of the table window.
  integer gap = 0;

  task drive_inputs;
    begin
      tick <= draw(64) == 0;
      req_valid <= 1'b0;
      req_kind <= draw(4);
      req_mac <= {$random(seed), $random(seed)};
      req_seq <= $random(seed);
      req_dirs <= draw(8);
      req_slot <= draw(1 << `CRS_TBL_SLOT_W);
      gap = gap + 1;
      if (gap >= 2 && rtl_init_done) begin
        case (draw(
            8
        ))
          0, 1, 2, 3, 4: begin
            req_valid <= 1'b1;
            next_op();
            ops = ops + 1;
            gap = 0;
          end
          5: begin
            req_valid <= 1'b1;
            req_kind  <= `CRS_HOPK_NONE;
            req_read  <= draw(4) == 0;
            gap = 0;
          end
          default: ;
        endcase
      end
    end
  endtask

  task restart;
    begin
      busy = 2'b00;
      twin_ready = 1'b0;
      gap = 0;
    end
  endtask

  // SEQUENCE
  initial begin
    release_reset();
    restart();
    for (source = 0; source < SOURCES; source = source + 1) next_seq[source] = $random(seed);
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    // Reset once more in mid-traffic. The ports drop their frames, as the ingress does.
    rst_n <= 1'b0;
    req_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    restart();
    cfg_hist_forget <= 16'd6;
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end
    req_valid <= 1'b0;

    repeat (40) @(posedge clk);
    $display(
        "%0d ops, %0d answers, %0d with duplicates, %0d behind, %0d stash overflows, %0d twin losses, %0d slot reads (%0d live), stash peak %0d, %0d mismatches",
        ops, answers, duplicates, behind, overflows, losses, slot_reads, live_reads, stash_peak,
        errors);
    finish_test(
        errors == 0 && duplicates > 0 && behind > 0 && overflows > 0 && losses > 0 &&
                live_reads > 0);
  end

endmodule
