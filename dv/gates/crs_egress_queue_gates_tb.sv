// Routed egress queue netlist against the RTL queue, from X and under random frames.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_egress_queue_gates_tb;

  localparam TEST_NAME = "gates_egress_queue";
  localparam integer PORT = 0;
  localparam integer RESET_CYCLES = 8;
  localparam integer STALL_EVERY = 6000;
  localparam integer STALL_CYCLES = 1500;
  localparam integer LOAD_CYCLES = 2500;
  localparam integer WATCHDOG = 200000;

  localparam [`CRS_LEN_W-1:0] MAXF_EXPRESS = 12'd512;
  localparam [`CRS_LEN_W-1:0] MAXF_NORMAL = 12'd1536;
  localparam [`CRS_QUOTA_W-1:0] QUOTA_EXPRESS = 9'd64;
  localparam [`CRS_QUOTA_W-1:0] QUOTA_NORMAL = 9'd192;

  `include "crs_gates_common.svh"

  reg     [`CRS_PHASE_W-1:0] phase = {`CRS_PHASE_W{1'b0}};
  reg                        in_valid = 1'b0;
  reg     [   `CRS_XW_W-1:0] in_data = {`CRS_XW_W{1'b0}};
  reg     [ `CRS_PORT_W-1:0] in_src = {`CRS_PORT_W{1'b0}};
  reg                        m_ready = 1'b0;

  wire                       rtl_m_valid;
  wire    [   `CRS_QW_W-1:0] rtl_m_data;
  wire                       rtl_adm_valid;
  wire                       rtl_adm_refused;
  wire    [ `CRS_PORT_W-1:0] rtl_adm_src;
  wire    [             2:0] rtl_ev;

  wire                       gate_m_valid;
  wire    [   `CRS_QW_W-1:0] gate_m_data;
  wire                       gate_adm_valid;
  wire                       gate_adm_refused;
  wire    [ `CRS_PORT_W-1:0] gate_adm_src;
  wire    [             2:0] gate_ev;

  integer                    frames = 0;
  integer                    beats = 0;
  integer                    admitted = 0;
  integer                    refused = 0;
  integer                    resends = 0;
  integer                    cycles = 25000;

  // CALENDAR
  // The phase follows the crossbar's counter, which restarts at zero with reset.
  always @(posedge clk) phase <= rst_n ? phase + 1'b1 : {`CRS_PHASE_W{1'b0}};

  // DESIGNS
  crs_egress_queue #(
      .PORT(PORT)
  ) u_rtl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_maxf_express (MAXF_EXPRESS),
      .cfg_maxf_normal  (MAXF_NORMAL),
      .cfg_quota_express(QUOTA_EXPRESS),
      .cfg_quota_normal (QUOTA_NORMAL),
      .phase            (phase),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .in_src           (in_src),
      .m_valid          (rtl_m_valid),
      .m_ready          (m_ready),
      .m_data           (rtl_m_data),
      .adm_valid        (rtl_adm_valid),
      .adm_refused      (rtl_adm_refused),
      .adm_src          (rtl_adm_src),
      .ev               (rtl_ev)
  );

  crs_egress_queue_gates u_gates (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_maxf_express (MAXF_EXPRESS),
      .cfg_maxf_normal  (MAXF_NORMAL),
      .cfg_quota_express(QUOTA_EXPRESS),
      .cfg_quota_normal (QUOTA_NORMAL),
      .phase            (phase),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .in_src           (in_src),
      .m_valid          (gate_m_valid),
      .m_ready          (m_ready),
      .m_data           (gate_m_data),
      .adm_valid        (gate_adm_valid),
      .adm_refused      (gate_adm_refused),
      .adm_src          (gate_adm_src),
      .ev               (gate_ev)
  );

  // COMPARISON
  // Control outputs must be known and equal from the first cycle after reset. A word to the
  // editor is compared only while m_valid is set, since the FIFO's data registers hold no reset.
  wire [7:0] rtl_control = {rtl_m_valid, rtl_adm_valid, rtl_adm_refused, rtl_adm_src, rtl_ev};
  wire [7:0] gate_control = {gate_m_valid, gate_adm_valid, gate_adm_refused, gate_adm_src, gate_ev};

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
      end else if (rtl_m_valid && (gate_m_data !== rtl_m_data)) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: word netlist %h, RTL %h", cycle, gate_m_data, rtl_m_data);
      end
      if (rtl_m_valid && m_ready) begin
        beats = beats + 1;
        if (rtl_m_data[`CRS_XW_FIRST] && rtl_m_data[`CRS_QW_RESEND]) resends = resends + 1;
      end
      if (rtl_adm_valid) begin
        if (rtl_adm_refused) refused = refused + 1;
        else admitted = admitted + 1;
      end
    end
  end

  // EDITOR BACKPRESSURE
  // A long stall now and then fills the queues, so admission refuses frames of both classes.
  always @(posedge clk) begin
    if ((cycle % STALL_EVERY) >= STALL_EVERY - STALL_CYCLES) m_ready <= 1'b0;
    else m_ready <= draw(8) != 0;
  end

  // FRAME SOURCES
  // Each input other than this egress sends frames in its own calendar slot: ring B tagged
  // frames, the interlink frames with a predicted length that is sometimes missing or wrong,
  // and the host frames that are held until complete.
  reg     [`CRS_NPORTS-1:0] active;
  integer                   length      [0:`CRS_NPORTS-1];
  integer                   words       [0:`CRS_NPORTS-1];
  integer                   index       [0:`CRS_NPORTS-1];
  reg     [  `CRS_XW_W-1:0] descriptor  [0:`CRS_NPORTS-1];
  reg     [`CRS_NPORTS-1:0] frame_error;

  task start_frame(input integer source);
    reg express;
    integer predicted;
    integer prediction_kind;
    begin
      express = draw(4) == 0;
      if (draw(8) == 0) length[source] = 60 + draw(express ? 452 : 1476);
      else length[source] = 60 + draw(200);
      words[source] = (length[source] + 3) / 4;
      index[source] = 0;
      frame_error[source] = draw(8) == 0;

      predicted = 0;
      prediction_kind = draw(8);
      if (source == `CRS_PORT_INTER) begin
        case (prediction_kind)
          0: predicted = 0;
          1: predicted = length[source] + 1 + draw(8);
          2: predicted = (length[source] > 68) ? length[source] - 1 - draw(8) : 60;
          default: predicted = length[source];
        endcase
      end

      descriptor[source] = {`CRS_XW_W{1'b0}};
      descriptor[source][`CRS_XW_EXPRESS] = express;
      descriptor[source][`CRS_XW_SRC] = source;
      descriptor[source][`CRS_XW_TAGGED] = (source == `CRS_PORT_A) || (source == `CRS_PORT_B);
      descriptor[source][`CRS_XW_VLAN] = draw(4) == 0;
      descriptor[source][`CRS_XW_HOLD] = (source == `CRS_PORT_HOST);
      descriptor[source][`CRS_XW_SEQ] = $random(seed);
      descriptor[source][`CRS_XW_PLEN] = predicted;
      active[source] = 1'b1;
      frames = frames + 1;
    end
  endtask

  function [`CRS_XW_W-1:0] next_word(input integer source);
    reg [`CRS_XW_W-1:0] word;
    begin
      word = descriptor[source];
      word[`CRS_XW_DATA] = $random(seed);
      word[`CRS_XW_FIRST] = (index[source] == 0);
      word[`CRS_XW_LAST] = (index[source] == words[source] - 1);
      word[`CRS_XW_COUNT] = word[`CRS_XW_LAST] ? ((length[source] - 1) % 4) : 2'd3;
      word[`CRS_XW_ERR] = word[`CRS_XW_LAST] && frame_error[source];
      next_word = word;
    end
  endfunction

  // Load alternates between heavy, which overruns the output, and light, which leaves it idle
  // so frames cut through.
  wire heavy = ((cycle / LOAD_CYCLES) % 2) == 0;

  // Drives the slot of the coming cycle. Slot phase p carries the input that faced this egress
  // at phase p - 1, and phase 1 carries none.
  task drive_slot;
    reg [`CRS_PHASE_W-1:0] next_phase;
    reg [ `CRS_PORT_W-1:0] source;
    begin
      next_phase = rst_n ? phase + 1'b1 : {`CRS_PHASE_W{1'b0}};
      source = PORT - (next_phase - 1'b1);
      in_valid <= 1'b0;
      if (rst_n && next_phase != 2'd1) begin
        if (!active[source] && (draw(heavy ? 4 : 64) == 0)) start_frame(source);
        if (active[source] && (draw(4) != 0)) begin
          in_valid <= 1'b1;
          in_src   <= source;
          in_data  <= next_word(source);
          index[source] = index[source] + 1;
          if (index[source] == words[source]) active[source] = 1'b0;
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 25000;
    active = {`CRS_NPORTS{1'b0}};
    release_reset();
    repeat (cycles) begin
      @(posedge clk);
      drive_slot();
    end

    // Reset once more in mid-traffic. The sources drop their frames, as the ingress does.
    rst_n <= 1'b0;
    active = {`CRS_NPORTS{1'b0}};
    in_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      drive_slot();
    end
    in_valid <= 1'b0;

    repeat (4000) @(posedge clk);
    $display("%0d frames in, %0d admitted, %0d refused, %0d resent, %0d words out, %0d mismatches",
             frames, admitted, refused, resends, beats, errors);
    finish_test(errors == 0 && admitted > 200 && refused > 0 && resends > 0 && beats > 5000);
  end

endmodule
