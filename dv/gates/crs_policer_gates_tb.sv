// Policer netlist against the RTL policers, from X and under random loads and debits.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_policer_gates_tb;

  localparam TEST_NAME = "gates_policer";
  localparam integer CYCLES = 10000;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 200000;
  localparam integer OUT_W = `CRS_POL_DEPTH_W + 2 * `CRS_POL_RATE_W + 64 + `CRS_RULES;

  `include "crs_gates_common.svh"

  reg     [     `CRS_RULE_W-1:0] wr_index = {`CRS_RULE_W{1'b0}};
  reg                            wr_valid = 1'b0;
  reg     [`CRS_POL_DEPTH_W-1:0] wr_sigma = {`CRS_POL_DEPTH_W{1'b0}};
  reg     [ `CRS_POL_RATE_W-1:0] wr_rho = {`CRS_POL_RATE_W{1'b0}};
  reg     [ `CRS_POL_RATE_W-1:0] wr_peak = {`CRS_POL_RATE_W{1'b0}};
  reg     [     `CRS_RULE_W-1:0] rd_index = {`CRS_RULE_W{1'b0}};
  reg                            debit_valid = 1'b0;
  reg     [     `CRS_RULE_W-1:0] debit_index = {`CRS_RULE_W{1'b0}};
  reg     [      `CRS_LEN_W-1:0] debit_bytes = {`CRS_LEN_W{1'b0}};

  wire    [`CRS_POL_DEPTH_W-1:0] rtl_rd_sigma;
  wire    [ `CRS_POL_RATE_W-1:0] rtl_rd_rho;
  wire    [ `CRS_POL_RATE_W-1:0] rtl_rd_peak;
  wire    [                31:0] rtl_rd_level_c;
  wire    [                31:0] rtl_rd_level_p;
  wire    [      `CRS_RULES-1:0] rtl_pass;

  wire    [`CRS_POL_DEPTH_W-1:0] gate_rd_sigma;
  wire    [ `CRS_POL_RATE_W-1:0] gate_rd_rho;
  wire    [ `CRS_POL_RATE_W-1:0] gate_rd_peak;
  wire    [                31:0] gate_rd_level_c;
  wire    [                31:0] gate_rd_level_p;
  wire    [      `CRS_RULES-1:0] gate_pass;

  reg     [      `CRS_RULES-1:0] last_pass = {`CRS_RULES{1'b0}};
  integer                        changes = 0;
  integer                        negative = 0;

  // DESIGNS
  crs_policer u_rtl (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid),
      .wr_index   (wr_index),
      .wr_sigma   (wr_sigma),
      .wr_rho     (wr_rho),
      .wr_peak    (wr_peak),
      .rd_index   (rd_index),
      .rd_sigma   (rtl_rd_sigma),
      .rd_rho     (rtl_rd_rho),
      .rd_peak    (rtl_rd_peak),
      .rd_level_c (rtl_rd_level_c),
      .rd_level_p (rtl_rd_level_p),
      .pass       (rtl_pass),
      .debit_valid(debit_valid),
      .debit_index(debit_index),
      .debit_bytes(debit_bytes)
  );

  crs_policer_gates u_gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid),
      .wr_index   (wr_index),
      .wr_sigma   (wr_sigma),
      .wr_rho     (wr_rho),
      .wr_peak    (wr_peak),
      .rd_index   (rd_index),
      .rd_sigma   (gate_rd_sigma),
      .rd_rho     (gate_rd_rho),
      .rd_peak    (gate_rd_peak),
      .rd_level_c (gate_rd_level_c),
      .rd_level_p (gate_rd_level_p),
      .pass       (gate_pass),
      .debit_valid(debit_valid),
      .debit_index(debit_index),
      .debit_bytes(debit_bytes)
  );

  // COMPARISON
  // Every output is known and equal from the first cycle after reset, because the levels clear
  // on the reset edge.
  wire [OUT_W-1:0] rtl_out = {
    rtl_rd_sigma, rtl_rd_rho, rtl_rd_peak, rtl_rd_level_c, rtl_rd_level_p, rtl_pass
  };
  wire [OUT_W-1:0] gate_out = {
    gate_rd_sigma, gate_rd_rho, gate_rd_peak, gate_rd_level_c, gate_rd_level_p, gate_pass
  };

  always @(negedge clk) begin
    if (rst_n) begin
      if (^gate_out === 1'bx) begin
        errors = errors + 1;
        if (errors < 10) $display("ERROR cycle %0d: unknown output from the netlist", cycle);
      end else if (gate_out !== rtl_out) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: policer %0d netlist %h %h pass %h, RTL %h %h pass %h",
              cycle,
              rd_index,
              gate_rd_level_c,
              gate_rd_level_p,
              gate_pass,
              rtl_rd_level_c,
              rtl_rd_level_p,
              rtl_pass
          );
      end
      if (rtl_pass !== last_pass) changes = changes + 1;
      if (rtl_rd_level_c[31] || rtl_rd_level_p[31]) negative = negative + 1;
      last_pass = rtl_pass;
    end
  end

  // STIMULUS
  // Rates of 0.05 to 1 byte a cycle against a debit of up to 1,536 bytes every few cycles on
  // eight busy policers, so levels run below zero and pass flags change. Reads sweep all 32.
  task drive_inputs;
    begin
      wr_valid <= draw(64) == 0;
      wr_index <= draw(`CRS_RULES);
      wr_sigma <= 1500 + draw(8000);
      wr_rho <= 3000 + draw(62000);
      wr_peak <= 8000 + draw(120000);
      rd_index <= draw(`CRS_RULES);
      debit_valid <= draw(4) == 0;
      debit_index <= (draw(4) == 0) ? draw(`CRS_RULES) : draw(8);
      debit_bytes <= 60 + draw(1477);
    end
  endtask

  // SEQUENCE
  initial begin
    release_reset();
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    // Reset once more in mid-traffic, with loads and debits still arriving.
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
    $display("%0d cycles, %0d pass flag changes, %0d negative level reads, %0d mismatches",
             2 * CYCLES, changes, negative, errors);
    finish_test(errors == 0 && changes > CYCLES / 100 && negative > 0);
  end

endmodule
