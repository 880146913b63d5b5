// Ternary match of the 32 classifier rules, lowest valid index first.
`include "crs_defs.vh"

module crs_classifier (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [ `CRS_ACT_W-1:0] cfg_default_action,
    input  wire                   wr_valid,
    input  wire [`CRS_RULE_W-1:0] wr_index,
    input  wire [ `CRS_KEY_W-1:0] wr_value,
    input  wire [ `CRS_KEY_W-1:0] wr_mask,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `CRS_ACT_W-1:0] wr_action,           // bits 3:1 unused
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`CRS_RULE_W-1:0] rd_index,
    output reg  [ `CRS_KEY_W-1:0] rd_value,            // rule rd_index, one cycle later
    output reg  [ `CRS_KEY_W-1:0] rd_mask,
    output reg  [ `CRS_ACT_W-1:0] rd_action,
    input  wire [ `CRS_KEY_W-1:0] key,                 // lookup stage 1
    input  wire [ `CRS_RULES-1:0] pol_pass,
    output reg                    hit,                 // lookup stage 3
    output reg  [`CRS_RULE_W-1:0] hit_index,
    output reg  [ `CRS_ACT_W-1:0] action,
    output reg                    police_ok
);

  localparam RULES = `CRS_RULES;
  localparam RULE_W = `CRS_RULE_W;
  localparam KEY_W = `CRS_KEY_W;
  localparam ACT_W = `CRS_ACT_W;

  // Bits 3:1 of an action are unused and always written as zero, so a rule keeps
  // only the fields from the egress mask up.
  localparam FIELD_LSB = 4;
  localparam FIELD_W = ACT_W - FIELD_LSB;

  // RULE WRITE
  // The action lands one cycle after value and mask, because it is read one
  // stage after the match. Every lookup then sees one whole rule.
  reg               act_wr_valid_reg;
  reg [ RULE_W-1:0] act_wr_index_reg;
  reg [FIELD_W-1:0] act_wr_fields_reg;

  always @(posedge clk) begin
    if (!rst_n) act_wr_valid_reg <= 1'b0;
    else act_wr_valid_reg <= wr_valid;
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      act_wr_index_reg  <= wr_index;
      act_wr_fields_reg <= wr_action[ACT_W-1:FIELD_LSB];
    end
  end

  // RULE ROWS
  // Each row loads through its own clock gate, which also opens in reset so that
  // the row clears on the reset edge.
  wire [  RULES-1:0] valid;
  wire [  KEY_W-1:0] value [0:RULES-1];
  wire [  KEY_W-1:0] mask  [0:RULES-1];
  wire [FIELD_W-1:0] fields[0:RULES-1];

  genvar r;
  generate
    for (r = 0; r < RULES; r = r + 1) begin : g_rule
      wire               row_write = wr_valid && (wr_index == r);
      wire               act_write = act_wr_valid_reg && (act_wr_index_reg == r);
      wire               row_clk;
      wire               act_clk;
      reg                valid_reg;
      reg  [  KEY_W-1:0] value_reg;
      reg  [  KEY_W-1:0] mask_reg;
      reg  [FIELD_W-1:0] fields_reg;

      crs_clock_gate u_row_gate (
          .clk      (clk),
          .enable   (row_write || !rst_n),
          .gated_clk(row_clk)
      );

      crs_clock_gate u_act_gate (
          .clk      (clk),
          .enable   (act_write || !rst_n),
          .gated_clk(act_clk)
      );

      always @(posedge row_clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          value_reg <= {KEY_W{1'b0}};
          mask_reg  <= {KEY_W{1'b0}};
        end else begin
          valid_reg <= wr_action[`CRS_ACT_VALID];
          value_reg <= wr_value;
          mask_reg  <= wr_mask;
        end
      end

      always @(posedge act_clk) begin
        if (!rst_n) fields_reg <= {FIELD_W{1'b0}};
        else fields_reg <= act_wr_fields_reg;
      end

      assign valid[r]  = valid_reg;
      assign value[r]  = value_reg;
      assign mask[r]   = mask_reg;
      assign fields[r] = fields_reg;
    end
  endgenerate

  // STAGE 1: MATCH
  reg [RULES-1:0] match;
  reg [RULES-1:0] match_reg;

  always @(*) begin : b_match
    integer k;
    for (k = 0; k < RULES; k = k + 1) begin
      match[k] = valid[k] && (((key ^ value[k]) & mask[k]) == {KEY_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    match_reg <= match;
  end

  // STAGE 2: PRIORITY PICK
  reg [  RULES-1:0] first;
  reg [ RULE_W-1:0] pick_index;
  reg [FIELD_W-1:0] pick_fields;

  always @(*) begin : b_pick
    integer k;
    reg lower;
    lower       = 1'b0;
    pick_index  = {RULE_W{1'b0}};
    pick_fields = {FIELD_W{1'b0}};
    for (k = 0; k < RULES; k = k + 1) begin
      first[k]    = match_reg[k] && !lower;
      lower       = lower || match_reg[k];
      pick_index  = pick_index | ({RULE_W{first[k]}} & k[RULE_W-1:0]);
      pick_fields = pick_fields | ({FIELD_W{first[k]}} & fields[k]);
    end
  end

  // The default action never polices.
  always @(posedge clk) begin
    hit       <= |match_reg;
    hit_index <= pick_index;
    police_ok <= |(first & pol_pass);
    if (|match_reg) action <= {pick_fields, {(FIELD_LSB - 1) {1'b0}}, 1'b1};
    else begin
      action                  <= cfg_default_action;
      action[`CRS_ACT_VALID]  <= 1'b0;
      action[`CRS_ACT_POLICE] <= 1'b0;
    end
  end

  // READBACK
  // The row is picked by an AND-OR over a decoded index, which maps to far fewer
  // cells than a mux tree. The result is registered, so that no path runs from
  // rd_index to the outputs when the unit is laid out on its own.
  reg [  RULES-1:0] rd_select;
  reg [  KEY_W-1:0] rd_row_value;
  reg [  KEY_W-1:0] rd_row_mask;
  reg [FIELD_W-1:0] rd_fields;
  reg               rd_valid;

  always @(*) begin : b_read
    integer k;
    rd_row_value = {KEY_W{1'b0}};
    rd_row_mask  = {KEY_W{1'b0}};
    rd_fields    = {FIELD_W{1'b0}};
    rd_valid     = 1'b0;
    for (k = 0; k < RULES; k = k + 1) begin
      rd_select[k] = rd_index == k[RULE_W-1:0];
      rd_row_value = rd_row_value | ({KEY_W{rd_select[k]}} & value[k]);
      rd_row_mask  = rd_row_mask | ({KEY_W{rd_select[k]}} & mask[k]);
      rd_fields    = rd_fields | ({FIELD_W{rd_select[k]}} & fields[k]);
      rd_valid     = rd_valid | (rd_select[k] & valid[k]);
    end
  end

  always @(posedge clk) begin
    rd_value  <= rd_row_value;
    rd_mask   <= rd_row_mask;
    rd_action <= {rd_fields, {(FIELD_LSB - 1) {1'b0}}, rd_valid};
  end

endmodule
