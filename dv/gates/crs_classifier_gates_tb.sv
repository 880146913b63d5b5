// Classifier netlist against the RTL classifier, from X and under random rules and keys.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_classifier_gates_tb;

  localparam TEST_NAME = "gates_classifier";
  localparam integer CYCLES = 10000;
  localparam integer RESET_CYCLES = 8;
  localparam integer WATCHDOG = 200000;
  localparam integer BASES = 4;
  localparam integer OUT_W = 2 * `CRS_KEY_W + `CRS_ACT_W + 1 + `CRS_RULE_W + `CRS_ACT_W + 1;

  `include "crs_gates_common.svh"

  reg     [ `CRS_ACT_W-1:0] cfg_default_action = `CRS_RST_DEFAULT_ACTION;
  reg                       wr_valid = 1'b0;
  reg     [`CRS_RULE_W-1:0] wr_index = {`CRS_RULE_W{1'b0}};
  reg     [ `CRS_KEY_W-1:0] wr_value = {`CRS_KEY_W{1'b0}};
  reg     [ `CRS_KEY_W-1:0] wr_mask = {`CRS_KEY_W{1'b0}};
  reg     [ `CRS_ACT_W-1:0] wr_action = {`CRS_ACT_W{1'b0}};
  reg     [`CRS_RULE_W-1:0] rd_index = {`CRS_RULE_W{1'b0}};
  reg     [ `CRS_KEY_W-1:0] key = {`CRS_KEY_W{1'b0}};
  reg     [ `CRS_RULES-1:0] pol_pass = {`CRS_RULES{1'b0}};

  wire    [ `CRS_KEY_W-1:0] rtl_rd_value;
  wire    [ `CRS_KEY_W-1:0] rtl_rd_mask;
  wire    [ `CRS_ACT_W-1:0] rtl_rd_action;
  wire                      rtl_hit;
  wire    [`CRS_RULE_W-1:0] rtl_hit_index;
  wire    [ `CRS_ACT_W-1:0] rtl_action;
  wire                      rtl_police_ok;

  wire    [ `CRS_KEY_W-1:0] gate_rd_value;
  wire    [ `CRS_KEY_W-1:0] gate_rd_mask;
  wire    [ `CRS_ACT_W-1:0] gate_rd_action;
  wire                      gate_hit;
  wire    [`CRS_RULE_W-1:0] gate_hit_index;
  wire    [ `CRS_ACT_W-1:0] gate_action;
  wire                      gate_police_ok;

  reg     [ `CRS_KEY_W-1:0] base                                         [0:BASES-1];
  integer                   hits = 0;
  integer                   misses = 0;
  integer                   policed = 0;
  integer                   index;

  // DESIGNS
  crs_classifier u_rtl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_default_action(cfg_default_action),
      .wr_valid          (wr_valid),
      .wr_index          (wr_index),
      .wr_value          (wr_value),
      .wr_mask           (wr_mask),
      .wr_action         (wr_action),
      .rd_index          (rd_index),
      .rd_value          (rtl_rd_value),
      .rd_mask           (rtl_rd_mask),
      .rd_action         (rtl_rd_action),
      .key               (key),
      .pol_pass          (pol_pass),
      .hit               (rtl_hit),
      .hit_index         (rtl_hit_index),
      .action            (rtl_action),
      .police_ok         (rtl_police_ok)
  );

  crs_classifier_gates u_gates (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_default_action(cfg_default_action),
      .wr_valid          (wr_valid),
      .wr_index          (wr_index),
      .wr_value          (wr_value),
      .wr_mask           (wr_mask),
      .wr_action         (wr_action),
      .rd_index          (rd_index),
      .rd_value          (gate_rd_value),
      .rd_mask           (gate_rd_mask),
      .rd_action         (gate_rd_action),
      .key               (key),
      .pol_pass          (pol_pass),
      .hit               (gate_hit),
      .hit_index         (gate_hit_index),
      .action            (gate_action),
      .police_ok         (gate_police_ok)
  );

  // COMPARISON
  // Every output is known and equal from the first cycle after reset, because the rule rows
  // clear on the reset edge.
  wire [OUT_W-1:0] rtl_out = {
    rtl_rd_value, rtl_rd_mask, rtl_rd_action, rtl_hit, rtl_hit_index, rtl_action, rtl_police_ok
  };
  wire [OUT_W-1:0] gate_out = {
    gate_rd_value,
    gate_rd_mask,
    gate_rd_action,
    gate_hit,
    gate_hit_index,
    gate_action,
    gate_police_ok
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
              "ERROR cycle %0d: hit netlist %b %0d %h %b, RTL %b %0d %h %b, read back %0s",
              cycle,
              gate_hit,
              gate_hit_index,
              gate_action,
              gate_police_ok,
              rtl_hit,
              rtl_hit_index,
              rtl_action,
              rtl_police_ok,
              ({gate_rd_value, gate_rd_mask, gate_rd_action} ===
               {rtl_rd_value, rtl_rd_mask, rtl_rd_action}) ? "equal" : "different"
          );
      end
      if (rtl_hit) hits = hits + 1;
      else misses = misses + 1;
      if (rtl_police_ok) policed = policed + 1;
    end
  end

  // STIMULUS
  // Keys and rule values are drawn near a few base keys and masks are sparse, so rules match,
  // overlap and miss in about equal measure.
  function [`CRS_KEY_W-1:0] random_key(input integer spread);
    reg [`CRS_KEY_W-1:0] value;
    integer bit_index;
    begin
      value = base[draw(BASES)];
      for (bit_index = 0; bit_index < spread; bit_index = bit_index + 1) begin
        value[draw(`CRS_KEY_W)] = $random(seed);
      end
      random_key = value;
    end
  endfunction

  function [`CRS_KEY_W-1:0] random_mask(input integer ones);
    reg [`CRS_KEY_W-1:0] value;
    integer bit_index;
    begin
      value = {`CRS_KEY_W{1'b0}};
      for (bit_index = 0; bit_index < ones; bit_index = bit_index + 1) begin
        value[draw(`CRS_KEY_W)] = 1'b1;
      end
      random_mask = value;
    end
  endfunction

  task drive_inputs;
    begin
      wr_valid <= draw(8) == 0;
      wr_index <= draw(`CRS_RULES);
      wr_value <= random_key(4);
      wr_mask <= random_mask(32 + draw(64));
      wr_action <= {$random(seed)} & 13'h1FF1;
      rd_index <= draw(`CRS_RULES);
      key <= random_key(draw(16));
      pol_pass <= $random(seed);
      if (draw(64) == 0) cfg_default_action <= $random(seed);
    end
  endtask

  // SEQUENCE
  initial begin
    release_reset();
    for (index = 0; index < BASES; index = index + 1) begin
      base[index] = {$random(seed), $random(seed), $random(seed), $random(seed)};
    end
    repeat (CYCLES) begin
      @(posedge clk);
      drive_inputs();
    end

    // Reset once more in mid-traffic, with rule writes still arriving.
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
    $display("%0d cycles, %0d hits, %0d misses, %0d policed passes, %0d mismatches", 2 * CYCLES,
             hits, misses, policed, errors);
    finish_test(errors == 0 && hits > CYCLES / 4 && misses > CYCLES / 4 && policed > 0);
  end

endmodule
