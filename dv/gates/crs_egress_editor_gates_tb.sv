// Routed editor netlist against the RTL editor, from X and under random frames.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_egress_editor_gates_tb;

  localparam TEST_NAME = "gates_editor";
  localparam integer FRAMES = 400;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 200000;

  `include "crs_gates_common.svh"

  reg     [          2:0] cfg_net_id = 3'd5;
  reg                     s_valid = 1'b0;
  reg     [`CRS_QW_W-1:0] s_data = {`CRS_QW_W{1'b0}};
  reg                     m_tready = 1'b0;

  wire                    rtl_s_ready;
  wire    [          7:0] rtl_tdata;
  wire                    rtl_tvalid;
  wire                    rtl_tlast;
  wire                    rtl_tuser;
  wire    [          2:0] rtl_ev;

  wire                    gate_s_ready;
  wire    [          7:0] gate_tdata;
  wire                    gate_tvalid;
  wire                    gate_tlast;
  wire                    gate_tuser;
  wire    [          2:0] gate_ev;

  integer                 beats = 0;

  // DESIGNS
  crs_egress_editor #(
      .PORT(0)
  ) u_rtl (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_net_id(cfg_net_id),
      .s_valid   (s_valid),
      .s_ready   (rtl_s_ready),
      .s_data    (s_data),
      .m_tdata   (rtl_tdata),
      .m_tvalid  (rtl_tvalid),
      .m_tready  (m_tready),
      .m_tlast   (rtl_tlast),
      .m_tuser   (rtl_tuser),
      .ev        (rtl_ev)
  );

  crs_egress_editor_gates u_gates (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_net_id(cfg_net_id),
      .s_valid   (s_valid),
      .s_ready   (gate_s_ready),
      .s_data    (s_data),
      .m_tdata   (gate_tdata),
      .m_tvalid  (gate_tvalid),
      .m_tready  (m_tready),
      .m_tlast   (gate_tlast),
      .m_tuser   (gate_tuser),
      .ev        (gate_ev)
  );

  // COMPARISON
  // Control outputs must be known and equal from the first cycle after reset. Data outputs are
  // compared on beats only, since the RTL's data registers start at X and hold no reset.
  always @(negedge clk) begin
    if (rst_n) begin
      if (^{gate_s_ready, gate_tvalid, gate_ev} === 1'bx) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: unknown control output from the netlist", cycle);
      end else if ({gate_s_ready, gate_tvalid, gate_ev} !== {rtl_s_ready, rtl_tvalid, rtl_ev}) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: control netlist %b%b%b, RTL %b%b%b",
              cycle,
              gate_s_ready,
              gate_tvalid,
              gate_ev,
              rtl_s_ready,
              rtl_tvalid,
              rtl_ev
          );
      end else if (rtl_tvalid && ({gate_tdata, gate_tlast, gate_tuser} !==
                                  {rtl_tdata, rtl_tlast, rtl_tuser})) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: beat netlist %h %b %b, RTL %h %b %b",
              cycle,
              gate_tdata,
              gate_tlast,
              gate_tuser,
              rtl_tdata,
              rtl_tlast,
              rtl_tuser
          );
      end
      if (rtl_tvalid && m_tready) beats = beats + 1;
    end
  end

  // OUTPUT BACKPRESSURE
  always @(posedge clk) m_tready <= draw(8) != 0;

  // FRAME SOURCE
  task send_word(input [`CRS_QW_W-1:0] word);
    begin
      s_data  <= word;
      s_valid <= 1'b1;
      @(posedge clk);
      while (!rtl_s_ready) @(posedge clk);
      s_valid <= 1'b0;
    end
  endtask

  task send_frame;
    integer length;
    integer words;
    integer index;
    reg [`CRS_QW_W-1:0] word;
    reg [1:0] source;
    reg [15:0] seq_number;
    reg [11:0] predicted;
    reg express;
    reg vlan;
    reg error;
    begin
      length = 60 + draw(256);
      words = (length + 3) / 4;
      source = draw(4);
      seq_number = $random(seed);
      vlan = draw(4) == 0;
      express = draw(2);
      error = draw(8) == 0;
      predicted = length + ((draw(8) == 0) ? (draw(8) - 4) : 0);
      for (index = 0; index < words; index = index + 1) begin
        word = {`CRS_QW_W{1'b0}};
        word[`CRS_XW_DATA] = $random(seed);
        word[`CRS_XW_FIRST] = (index == 0);
        word[`CRS_XW_LAST] = (index == words - 1);
        word[`CRS_XW_COUNT] = (index == words - 1) ? ((length - 1) % 4) : 2'd3;
        word[`CRS_XW_ERR] = (index == words - 1) && error;
        word[`CRS_XW_EXPRESS] = express;
        word[`CRS_XW_SRC] = source;
        word[`CRS_XW_TAGGED] = (source == `CRS_PORT_A) || (source == `CRS_PORT_B);
        word[`CRS_XW_VLAN] = vlan;
        word[`CRS_XW_SEQ] = seq_number;
        word[`CRS_XW_PLEN] = predicted;
        send_word(word);
        if (draw(4) == 0) @(posedge clk);
      end
    end
  endtask

  // SEQUENCE
  integer frame;
  initial begin
    release_reset();
    @(posedge clk);
    for (frame = 0; frame < FRAMES; frame = frame + 1) send_frame();
    repeat (4000) @(posedge clk);
    $display("%0d frames in, %0d beats out, %0d mismatches", FRAMES, beats, errors);
    finish_test(errors == 0 && beats > FRAMES * 60);
  end

endmodule
