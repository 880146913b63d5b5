// Routed ingress netlist against the RTL ingress, from X and under random frames and decisions.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_ingress_gates_tb;

  localparam integer FRAMES = 600;
  localparam integer RESET_CYCLES = 8;
  localparam integer INIT_CYCLES = 40;
  localparam integer WATCHDOG = 400000;
  localparam integer DECISION_DELAY = 7;
  localparam integer ADMISSION_DELAY = 1;
  localparam [`CRS_PORT_W-1:0] SELF = `CRS_PORT_A;

  reg                        clk = 1'b0;
  reg                        rst_n = 1'b0;
  reg                        init_done = 1'b0;
  reg     [             2:0] cfg_net_id = 3'd5;
  reg     [ `CRS_NPORTS-1:0] adm_valid = {`CRS_NPORTS{1'b0}};
  reg     [ `CRS_NPORTS-1:0] adm_refused = {`CRS_NPORTS{1'b0}};
  reg     [             7:0] s_tdata = 8'd0;
  reg                        s_tvalid = 1'b0;
  reg                        s_tlast = 1'b0;
  reg                        s_tuser = 1'b0;
  reg                        op_ready = 1'b0;
  reg                        dec_valid = 1'b0;
  reg     [  `CRS_DEC_W-1:0] dec_data = {`CRS_DEC_W{1'b0}};
  reg     [`CRS_PHASE_W-1:0] phase = {`CRS_PHASE_W{1'b0}};

  wire                       rtl_s_tready;
  wire                       rtl_op_valid;
  wire    [   `CRS_OP_W-1:0] rtl_op_data;
  wire                       rtl_xw_valid;
  wire    [   `CRS_XW_W-1:0] rtl_xw_data;
  wire    [  `CRS_IEV_W-1:0] rtl_ev;

  wire                       gate_s_tready;
  wire                       gate_op_valid;
  wire    [   `CRS_OP_W-1:0] gate_op_data;
  wire                       gate_xw_valid;
  wire    [   `CRS_XW_W-1:0] gate_xw_data;
  wire    [  `CRS_IEV_W-1:0] gate_ev;

  integer                    errors = 0;
  integer                    ops = 0;
  integer                    words = 0;
  integer                    cycle = 0;
  integer                    seed = 1;
  integer                    frame;
  integer                    frames;

  always #1.5 clk = !clk;

  // DESIGNS
  crs_ingress #(
      .PORT(0)
  ) u_rtl (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .cfg_net_id (cfg_net_id),
      .adm_valid  (adm_valid),
      .adm_refused(adm_refused),
      .s_tdata    (s_tdata),
      .s_tvalid   (s_tvalid),
      .s_tready   (rtl_s_tready),
      .s_tlast    (s_tlast),
      .s_tuser    (s_tuser),
      .op_valid   (rtl_op_valid),
      .op_ready   (op_ready),
      .op_data    (rtl_op_data),
      .dec_valid  (dec_valid),
      .dec_data   (dec_data),
      .phase      (phase),
      .xw_valid   (rtl_xw_valid),
      .xw_data    (rtl_xw_data),
      .ev         (rtl_ev)
  );

  crs_ingress_gates u_gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .cfg_net_id (cfg_net_id),
      .adm_valid  (adm_valid),
      .adm_refused(adm_refused),
      .s_tdata    (s_tdata),
      .s_tvalid   (s_tvalid),
      .s_tready   (gate_s_tready),
      .s_tlast    (s_tlast),
      .s_tuser    (s_tuser),
      .op_valid   (gate_op_valid),
      .op_ready   (op_ready),
      .op_data    (gate_op_data),
      .dec_valid  (dec_valid),
      .dec_data   (dec_data),
      .phase      (phase),
      .xw_valid   (gate_xw_valid),
      .xw_data    (gate_xw_data),
      .ev         (gate_ev)
  );

  // COMPARISON
  // Control outputs and the crossbar word, whose register is reset, must be known and equal from
  // the first cycle after reset. An op is compared only while it is offered, since the op queue
  // holds no reset.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
      if (^{gate_s_tready, gate_op_valid, gate_xw_valid, gate_xw_data, gate_ev} === 1'bx) begin
        errors = errors + 1;
        if (errors < 10) $display("ERROR cycle %0d: unknown output from the netlist", cycle);
      end else if ({gate_s_tready, gate_op_valid, gate_xw_valid, gate_xw_data, gate_ev} !==
                   {rtl_s_tready, rtl_op_valid, rtl_xw_valid, rtl_xw_data, rtl_ev}) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: netlist ready %b op %b word %b %h ev %b, RTL %b %b %b %h %b",
              cycle,
              gate_s_tready,
              gate_op_valid,
              gate_xw_valid,
              gate_xw_data,
              gate_ev,
              rtl_s_tready,
              rtl_op_valid,
              rtl_xw_valid,
              rtl_xw_data,
              rtl_ev
          );
      end else if (rtl_op_valid && gate_op_data !== rtl_op_data) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: op netlist %h, RTL %h", cycle, gate_op_data, rtl_op_data);
      end
      if (rtl_op_valid && op_ready) ops = ops + 1;
      if (rtl_xw_valid) words = words + 1;
    end
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("TEST FAILED gates_ingress");
      $finish;
    end
  end

  // The low bits of $random repeat with a short period, so every draw takes its top bits.
  function integer draw(input integer range);
    draw = ({$random(seed)} >> 16) % range;
  endfunction

  // NEIGHBOURS
  // The crossbar phase runs from reset. The lookup answers each header op exactly seven cycles
  // after it is taken, and every output answers a first word two cycles after the ingress sends
  // it, as the crossbar register and the queue's admission stage do. Both follow the RTL's outputs.
  reg [DECISION_DELAY-1:0] header_taken = {DECISION_DELAY{1'b0}};
  reg [`CRS_NPORTS-1:0] first_sent[0:ADMISSION_DELAY-1];
  integer stage;
  integer output_port;

  initial begin
    for (stage = 0; stage < ADMISSION_DELAY; stage = stage + 1)
    first_sent[stage] = {`CRS_NPORTS{1'b0}};
  end

  always @(posedge clk) begin
    op_ready <= draw(4) != 0;
    if (!rst_n) begin
      phase <= {`CRS_PHASE_W{1'b0}};
      header_taken <= {DECISION_DELAY{1'b0}};
      dec_valid <= 1'b0;
      adm_valid <= {`CRS_NPORTS{1'b0}};
      for (stage = 0; stage < ADMISSION_DELAY; stage = stage + 1)
      first_sent[stage] <= {`CRS_NPORTS{1'b0}};
    end else begin
      phase <= phase + 1'b1;

      header_taken <= {
        header_taken[DECISION_DELAY-2:0],
        rtl_op_valid && op_ready && rtl_op_data[`CRS_OP_KIND] == `CRS_OPK_HEADER
      };
      dec_valid <= header_taken[DECISION_DELAY-2];
      dec_data <= {$random(seed)} & {`CRS_DEC_W{1'b1}};

      first_sent[0] <= {`CRS_NPORTS{1'b0}};
      if (rtl_xw_valid && rtl_xw_data[`CRS_XW_FIRST]) begin
        output_port = (SELF + phase) % `CRS_NPORTS;
        first_sent[0][output_port] <= 1'b1;
      end
      for (stage = 1; stage < ADMISSION_DELAY; stage = stage + 1)
      first_sent[stage] <= first_sent[stage-1];
      adm_valid   <= first_sent[ADMISSION_DELAY-1];
      adm_refused <= draw(16);
    end
  end

  // FRAME SOURCE
  // Ring frames, mostly HSR tagged, some with a VLAN tag, with runts, long frames and bad ends.
  task send_byte(input [7:0] value, input last, input bad);
    begin
      s_tdata  <= value;
      s_tvalid <= 1'b1;
      s_tlast  <= last;
      s_tuser  <= bad;
      @(posedge clk);
      while (!rtl_s_tready) @(posedge clk);
      s_tvalid <= 1'b0;
      s_tlast  <= 1'b0;
      s_tuser  <= 1'b0;
      if (draw(4) == 0) @(posedge clk);
    end
  endtask

  task send_frame;
    integer length;
    integer index;
    reg [8*24-1:0] header;
    reg [15:0] inner_type;
    reg [15:0] lsdu;
    reg [15:0] sequence_number;
    reg hsr_tag;
    reg vlan;
    reg bad;
    begin
      case (draw(
          8
      ))
        0: length = 1 + draw(60);
        1: length = 300 + draw(1400);
        default: length = 60 + draw(200);
      endcase
      hsr_tag = draw(8) != 0;
      vlan = draw(4) == 0;
      bad = draw(8) == 0;
      case (draw(
          4
      ))
        0: inner_type = `CRS_ETYPE_SUP;
        1: inner_type = `CRS_ETYPE_IPV6;
        2: inner_type = draw(2) ? `CRS_ETYPE_ARP : 16'h05DC;
        default: inner_type = `CRS_ETYPE_IPV4;
      endcase
      lsdu = draw(8) == 0 ? $random(seed) : length - 14;
      sequence_number = $random(seed);
      header = {
        $random(seed), $random(seed), $random(seed), $random(seed), $random(seed), $random(seed)
      };
      header[8*24-1-:8] = draw(4) == 0 ? 8'hFF : 8'h02;
      if (vlan) begin
        header[8*24-1-12*8-:32] = {`CRS_ETYPE_VLAN, 16'h0005};
        if (hsr_tag)
          header[8*24-1-16*8-:48] = {
            `CRS_ETYPE_HSR,
            {draw(2) ? cfg_net_id : 3'd2, draw(2) == 0, lsdu[11:0]},
            inner_type[15:0]
          };
        else header[8*24-1-16*8-:16] = inner_type;
      end else if (hsr_tag) begin
        header[8*24-1-12*8-:64] = {
          `CRS_ETYPE_HSR,
          {draw(2) ? cfg_net_id : 3'd2, draw(2) == 0, lsdu[11:0]},
          sequence_number,
          inner_type
        };
      end else begin
        header[8*24-1-12*8-:16] = inner_type;
      end
      for (index = 0; index < length; index = index + 1) begin
        send_byte(index < 24 ? header[8*24-1-8*index-:8] : $random(seed), index == length - 1,
                  bad && index == length - 1);
      end
    end
  endtask

  task reset_design;
    begin
      rst_n <= 1'b0;
      init_done <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      repeat (INIT_CYCLES) @(posedge clk);
      init_done <= 1'b1;
    end
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = FRAMES;
    fork
      reset_design();
      begin
        repeat (RESET_CYCLES + 4) @(posedge clk);
        for (frame = 0; frame < frames / 2; frame = frame + 1) send_frame();
      end
    join

    // Reset once more in the middle of a frame.
    fork
      send_frame();
      begin
        repeat (20) @(posedge clk);
        reset_design();
      end
    join
    for (frame = 0; frame < frames / 2; frame = frame + 1) send_frame();

    repeat (2000) @(posedge clk);
    $display("%0d frames in, %0d ops and %0d crossbar words compared, %0d mismatches", frames, ops,
             words, errors);
    if (errors == 0 && ops > frames && words > frames * 10) $display("TEST PASSED gates_ingress");
    else $display("TEST FAILED gates_ingress");
    $finish;
  end

endmodule
