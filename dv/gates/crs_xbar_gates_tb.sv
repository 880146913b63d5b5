// Routed crossbar netlist against the RTL crossbar, from X and under random words.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_xbar_gates_tb;

  localparam TEST_NAME = "gates_xbar";
  localparam integer CYCLES = 20000;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 200000;
  localparam integer DATA_W = `CRS_NPORTS * `CRS_XW_W;
  localparam integer SRC_W = `CRS_NPORTS * `CRS_PORT_W;

  `include "crs_gates_common.svh"

  reg     [ `CRS_NPORTS-1:0] in_valid = {`CRS_NPORTS{1'b0}};
  reg     [      DATA_W-1:0] in_data = {DATA_W{1'b0}};

  wire    [`CRS_PHASE_W-1:0] rtl_phase;
  wire    [ `CRS_NPORTS-1:0] rtl_out_valid;
  wire    [      DATA_W-1:0] rtl_out_data;
  wire    [       SRC_W-1:0] rtl_out_src;

  wire    [`CRS_PHASE_W-1:0] gate_phase;
  wire    [ `CRS_NPORTS-1:0] gate_out_valid;
  wire    [      DATA_W-1:0] gate_out_data;
  wire    [       SRC_W-1:0] gate_out_src;

  integer                    words = 0;
  integer                    port;

  // DESIGNS
  crs_xbar u_rtl (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (rtl_phase),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(rtl_out_valid),
      .out_data (rtl_out_data),
      .out_src  (rtl_out_src)
  );

  crs_xbar_gates u_gates (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (gate_phase),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(gate_out_valid),
      .out_data (gate_out_data),
      .out_src  (gate_out_src)
  );

  // COMPARISON
  // Phase, valids and sources must be known and equal from the first cycle after reset. A data
  // word is compared only where its valid is set, since the data registers hold no reset.
  always @(negedge clk) begin
    if (rst_n) begin
      if (^{gate_phase, gate_out_valid, gate_out_src} === 1'bx) begin
        errors = errors + 1;
        if (errors < 10)
          $display("ERROR cycle %0d: unknown control output from the netlist", cycle);
      end else if ({gate_phase, gate_out_valid, gate_out_src} !==
                   {rtl_phase, rtl_out_valid, rtl_out_src}) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: control netlist %h %b %h, RTL %h %b %h",
              cycle,
              gate_phase,
              gate_out_valid,
              gate_out_src,
              rtl_phase,
              rtl_out_valid,
              rtl_out_src
          );
      end else begin
        for (port = 0; port < `CRS_NPORTS; port = port + 1) begin
          if (rtl_out_valid[port]) begin
            words = words + 1;
            if (gate_out_data[port*`CRS_XW_W+:`CRS_XW_W] !==
                rtl_out_data[port*`CRS_XW_W+:`CRS_XW_W]) begin
              errors = errors + 1;
              if (errors < 10)
                $display(
                    "ERROR cycle %0d: output %0d word netlist %h, RTL %h",
                    cycle,
                    port,
                    gate_out_data[port*`CRS_XW_W+:`CRS_XW_W],
                    rtl_out_data[port*`CRS_XW_W+:`CRS_XW_W]
                );
            end
          end
        end
      end
    end
  end

  // WORD SOURCE
  // Each input offers a random word in three cycles of four on average, also while it faces
  // itself, so only the calendar decides what passes.
  task drive_inputs;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 32) begin
        in_data[bit_index+:32] <= $random(seed);
      end
      for (port = 0; port < `CRS_NPORTS; port = port + 1) begin
        in_valid[port] <= draw(4) != 0;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    release_reset();
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    // Reset once more in mid-traffic, with the inputs still busy.
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      drive_inputs();
    end
    rst_n <= 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    repeat (4) @(posedge clk);
    $display("%0d cycles, %0d words compared, %0d mismatches", 2 * CYCLES, words, errors);
    finish_test(errors == 0 && words > CYCLES);
  end

endmodule
