// Committed and peak token buckets of the 32 classifier rules.
`include "crs_defs.vh"

module crs_policer (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        wr_valid,
    input  wire [     `CRS_RULE_W-1:0] wr_index,
    input  wire [`CRS_POL_DEPTH_W-1:0] wr_sigma,
    input  wire [ `CRS_POL_RATE_W-1:0] wr_rho,
    input  wire [ `CRS_POL_RATE_W-1:0] wr_peak,
    input  wire [     `CRS_RULE_W-1:0] rd_index,
    output reg  [`CRS_POL_DEPTH_W-1:0] rd_sigma,     // policer rd_index, one cycle later
    output reg  [ `CRS_POL_RATE_W-1:0] rd_rho,
    output reg  [ `CRS_POL_RATE_W-1:0] rd_peak,
    output wire [                31:0] rd_level_c,
    output wire [                31:0] rd_level_p,
    output wire [      `CRS_RULES-1:0] pass,         // both levels above zero
    input  wire                        debit_valid,
    input  wire [     `CRS_RULE_W-1:0] debit_index,
    input  wire [      `CRS_LEN_W-1:0] debit_bytes   // wire bytes
);

  localparam RULES = `CRS_RULES;
  localparam RULE_W = `CRS_RULE_W;
  localparam DEPTH_W = `CRS_POL_DEPTH_W;
  localparam RATE_W = `CRS_POL_RATE_W;
  localparam FRAC_W = `CRS_POL_FRAC_W;
  localparam LEN_W = `CRS_LEN_W;
  localparam SHIFT = $clog2(`CRS_POL_REFILL_CYCLES);
  localparam INC_W = RATE_W + SHIFT;
  localparam TAKE_W = LEN_W + 1;

  // A committed level may pass sigma by one refill before the cap. A peak level
  // may fall four frames below zero, one passed frame per input.
  localparam LEVEL_C_W = DEPTH_W + FRAC_W + 2;
  localparam PEAK_INT_W = 14;
  localparam LEVEL_P_W = PEAK_INT_W + FRAC_W;
  localparam [PEAK_INT_W-1:0] PEAK_DEPTH = `CRS_POL_PEAK_DEPTH;
  localparam [LEVEL_P_W-1:0] PEAK_FULL = {PEAK_DEPTH, {FRAC_W{1'b0}}};
  localparam BYTES_C_W = LEVEL_C_W - FRAC_W;  // level in whole bytes
  localparam BYTES_P_W = LEVEL_P_W - FRAC_W;

  // Rows of every policer, two's complement levels with 16 fraction bits
  wire [  DEPTH_W-1:0] sigma        [0:RULES-1];
  wire [   RATE_W-1:0] rho          [0:RULES-1];
  wire [   RATE_W-1:0] peak         [0:RULES-1];
  wire [LEVEL_C_W-1:0] level_c      [0:RULES-1];
  wire [LEVEL_P_W-1:0] level_p      [0:RULES-1];

  // INDEX DECODE
  // Every row read is an AND-OR over a decoded index, which maps to far fewer
  // cells than a mux tree.
  reg  [   RULE_W-1:0] turn_reg;
  reg  [    RULES-1:0] turn_select;
  reg  [    RULES-1:0] debit_select;
  reg  [    RULES-1:0] rd_select;

  always @(*) begin : b_decode
    integer k;
    for (k = 0; k < RULES; k = k + 1) begin
      turn_select[k]  = turn_reg == k[RULE_W-1:0];
      debit_select[k] = debit_index == k[RULE_W-1:0];
      rd_select[k]    = rd_index == k[RULE_W-1:0];
    end
  end

  // ROW READS
  reg [  DEPTH_W-1:0] turn_sigma;
  reg [   RATE_W-1:0] turn_rho;
  reg [   RATE_W-1:0] turn_peak;
  reg [LEVEL_C_W-1:0] turn_level_c;
  reg [LEVEL_P_W-1:0] turn_level_p;
  reg [LEVEL_C_W-1:0] debit_old_c;
  reg [LEVEL_P_W-1:0] debit_old_p;
  reg [  DEPTH_W-1:0] rd_row_sigma;
  reg [   RATE_W-1:0] rd_row_rho;
  reg [   RATE_W-1:0] rd_row_peak;
  reg [BYTES_C_W-1:0] rd_bytes_c;
  reg [BYTES_P_W-1:0] rd_bytes_p;

  always @(*) begin : b_read
    integer k;
    turn_sigma   = {DEPTH_W{1'b0}};
    turn_rho     = {RATE_W{1'b0}};
    turn_peak    = {RATE_W{1'b0}};
    turn_level_c = {LEVEL_C_W{1'b0}};
    turn_level_p = {LEVEL_P_W{1'b0}};
    debit_old_c  = {LEVEL_C_W{1'b0}};
    debit_old_p  = {LEVEL_P_W{1'b0}};
    rd_row_sigma = {DEPTH_W{1'b0}};
    rd_row_rho   = {RATE_W{1'b0}};
    rd_row_peak  = {RATE_W{1'b0}};
    rd_bytes_c   = {BYTES_C_W{1'b0}};
    rd_bytes_p   = {BYTES_P_W{1'b0}};
    for (k = 0; k < RULES; k = k + 1) begin
      turn_sigma   = turn_sigma | ({DEPTH_W{turn_select[k]}} & sigma[k]);
      turn_rho     = turn_rho | ({RATE_W{turn_select[k]}} & rho[k]);
      turn_peak    = turn_peak | ({RATE_W{turn_select[k]}} & peak[k]);
      turn_level_c = turn_level_c | ({LEVEL_C_W{turn_select[k]}} & level_c[k]);
      turn_level_p = turn_level_p | ({LEVEL_P_W{turn_select[k]}} & level_p[k]);
      debit_old_c  = debit_old_c | ({LEVEL_C_W{debit_select[k]}} & level_c[k]);
      debit_old_p  = debit_old_p | ({LEVEL_P_W{debit_select[k]}} & level_p[k]);
      rd_row_sigma = rd_row_sigma | ({DEPTH_W{rd_select[k]}} & sigma[k]);
      rd_row_rho   = rd_row_rho | ({RATE_W{rd_select[k]}} & rho[k]);
      rd_row_peak  = rd_row_peak | ({RATE_W{rd_select[k]}} & peak[k]);
      rd_bytes_c   = rd_bytes_c | ({BYTES_C_W{rd_select[k]}} & level_c[k][LEVEL_C_W-1:FRAC_W]);
      rd_bytes_p   = rd_bytes_p | ({BYTES_P_W{rd_select[k]}} & level_p[k][LEVEL_P_W-1:FRAC_W]);
    end
  end

  // REFILL READ
  // One policer per cycle takes its refill. The sum is written back a cycle
  // later, so a debit of that policer in either cycle is folded into the write.
  reg fill_valid_reg;
  reg [RULE_W-1:0] fill_index_reg;
  reg [LEVEL_C_W-1:0] fill_sum_c_reg;
  reg [LEVEL_P_W-1:0] fill_sum_p_reg;
  reg [DEPTH_W-1:0] fill_depth_reg;
  reg [LEN_W-1:0] fill_carry_reg;  // debit taken in the read cycle

  wire [INC_W-1:0] turn_inc_c = {turn_rho, {SHIFT{1'b0}}};
  wire [INC_W-1:0] turn_inc_p = {turn_peak, {SHIFT{1'b0}}};
  wire [LEVEL_C_W-1:0] turn_sum_c = turn_level_c + {{(LEVEL_C_W - INC_W) {1'b0}}, turn_inc_c};
  wire [LEVEL_P_W-1:0] turn_sum_p = turn_level_p + {{(LEVEL_P_W - INC_W) {1'b0}}, turn_inc_p};

  wire write_turn = wr_valid && (wr_index == turn_reg);
  wire debit_turn = debit_valid && (debit_index == turn_reg);
  wire debit_fill = debit_valid && fill_valid_reg && (debit_index == fill_index_reg);
  wire debit_write = debit_valid && wr_valid && (debit_index == wr_index);

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg       <= {RULE_W{1'b0}};
      fill_valid_reg <= 1'b0;
      fill_carry_reg <= {LEN_W{1'b0}};
    end else begin
      turn_reg       <= turn_reg + 1'b1;
      fill_valid_reg <= !write_turn;
      fill_carry_reg <= (debit_turn && !write_turn) ? debit_bytes : {LEN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    fill_index_reg <= turn_reg;
    fill_sum_c_reg <= turn_sum_c;
    fill_sum_p_reg <= turn_sum_p;
    fill_depth_reg <= turn_sigma;
  end

  // REFILL WRITE
  // The cap applies to the refill before the debit, in parallel subtracts.
  wire [   TAKE_W-1:0] fill_take = {1'b0, fill_carry_reg} + (debit_fill ? {1'b0, debit_bytes} : {TAKE_W{1'b0}});
  wire [LEVEL_C_W-1:0] fill_take_c = {
    {(LEVEL_C_W - TAKE_W - FRAC_W) {1'b0}}, fill_take, {FRAC_W{1'b0}}
  };
  wire [LEVEL_P_W-1:0] fill_take_p = {
    {(LEVEL_P_W - TAKE_W - FRAC_W) {1'b0}}, fill_take, {FRAC_W{1'b0}}
  };
  wire [LEVEL_C_W-1:0] fill_full_c = {2'b00, fill_depth_reg, {FRAC_W{1'b0}}};
  wire fill_over_c = $signed(fill_sum_c_reg) > $signed(fill_full_c);
  wire fill_over_p = $signed(fill_sum_p_reg) > $signed(PEAK_FULL);
  wire [LEVEL_C_W-1:0] fill_level_c = fill_over_c ? (fill_full_c - fill_take_c) : (fill_sum_c_reg - fill_take_c);
  wire [LEVEL_P_W-1:0] fill_level_p = fill_over_p ? (PEAK_FULL - fill_take_p) : (fill_sum_p_reg - fill_take_p);

  // WRITE AND DEBIT
  wire [LEVEL_C_W-1:0] debit_c = {
    {(LEVEL_C_W - LEN_W - FRAC_W) {1'b0}}, debit_bytes, {FRAC_W{1'b0}}
  };
  wire [LEVEL_P_W-1:0] debit_p = {
    {(LEVEL_P_W - LEN_W - FRAC_W) {1'b0}}, debit_bytes, {FRAC_W{1'b0}}
  };
  wire [LEVEL_C_W-1:0] write_full_c = {2'b00, wr_sigma, {FRAC_W{1'b0}}};
  wire [LEVEL_C_W-1:0] write_level_c = write_full_c - (debit_write ? debit_c : {LEVEL_C_W{1'b0}});
  wire [LEVEL_P_W-1:0] write_level_p = PEAK_FULL - (debit_write ? debit_p : {LEVEL_P_W{1'b0}});
  wire [LEVEL_C_W-1:0] debit_level_c = debit_old_c - debit_c;
  wire [LEVEL_P_W-1:0] debit_level_p = debit_old_p - debit_p;

  // PASS FLAGS
  // Each row keeps its pass flag beside its levels. The flag is worked out once
  // per source here, not once per row.
  wire write_pass = !write_level_c[LEVEL_C_W-1] && (|write_level_c)
      && !write_level_p[LEVEL_P_W-1] && (|write_level_p);
  wire fill_pass = !fill_level_c[LEVEL_C_W-1] && (|fill_level_c)
      && !fill_level_p[LEVEL_P_W-1] && (|fill_level_p);
  wire debit_pass = !debit_level_c[LEVEL_C_W-1] && (|debit_level_c)
      && !debit_level_p[LEVEL_P_W-1] && (|debit_level_p);

  // POLICER ROWS
  // A row takes a write, else its refill, else a debit. A debit of the policer in
  // its refill read cycle is carried into the refill write instead. Each bank
  // loads through its own clock gate, which also opens in reset. The selects are
  // low in reset, so the AND-OR below clears the levels on that edge.
  genvar i;
  generate
    for (i = 0; i < RULES; i = i + 1) begin : g_policer
      wire write_row = rst_n && wr_valid && (wr_index == i);
      wire fill_row = rst_n && fill_valid_reg && (fill_index_reg == i) && !write_row;
      wire debit_row = rst_n && debit_valid && debit_select[i] && !debit_turn && !write_row && !fill_row;
      wire config_clk;
      wire level_clk;
      reg [DEPTH_W-1:0] sigma_reg;
      reg [RATE_W-1:0] rho_reg;
      reg [RATE_W-1:0] peak_reg;
      reg [LEVEL_C_W-1:0] level_c_reg;
      reg [LEVEL_P_W-1:0] level_p_reg;
      reg pass_reg;

      crs_clock_gate u_config_gate (
          .clk      (clk),
          .enable   (write_row || !rst_n),
          .gated_clk(config_clk)
      );

      crs_clock_gate u_level_gate (
          .clk      (clk),
          .enable   (write_row || fill_row || debit_row || !rst_n),
          .gated_clk(level_clk)
      );

      always @(posedge config_clk) begin
        if (!rst_n) begin
          sigma_reg <= {DEPTH_W{1'b0}};
          rho_reg   <= {RATE_W{1'b0}};
          peak_reg  <= {RATE_W{1'b0}};
        end else begin
          sigma_reg <= wr_sigma;
          rho_reg   <= wr_rho;
          peak_reg  <= wr_peak;
        end
      end

      always @(posedge level_clk) begin
        level_c_reg <= ({LEVEL_C_W{write_row}} & write_level_c) |
            ({LEVEL_C_W{fill_row}} & fill_level_c) | ({LEVEL_C_W{debit_row}} & debit_level_c);
        level_p_reg <= ({LEVEL_P_W{write_row}} & write_level_p) |
            ({LEVEL_P_W{fill_row}} & fill_level_p) | ({LEVEL_P_W{debit_row}} & debit_level_p);
        pass_reg <= (write_row && write_pass) || (fill_row && fill_pass) || (debit_row && debit_pass);
      end

      assign sigma[i]   = sigma_reg;
      assign rho[i]     = rho_reg;
      assign peak[i]    = peak_reg;
      assign level_c[i] = level_c_reg;
      assign level_p[i] = level_p_reg;
      assign pass[i]    = pass_reg;
    end
  endgenerate

  // READBACK
  // The read is registered, so that no path runs from rd_index to the outputs when
  // the unit is laid out on its own. Levels read in whole bytes, rounded down.
  reg [BYTES_C_W-1:0] rd_bytes_c_reg;
  reg [BYTES_P_W-1:0] rd_bytes_p_reg;

  always @(posedge clk) begin
    rd_sigma       <= rd_row_sigma;
    rd_rho         <= rd_row_rho;
    rd_peak        <= rd_row_peak;
    rd_bytes_c_reg <= rd_bytes_c;
    rd_bytes_p_reg <= rd_bytes_p;
  end

  assign rd_level_c = {{(32 - BYTES_C_W) {rd_bytes_c_reg[BYTES_C_W-1]}}, rd_bytes_c_reg};
  assign rd_level_p = {{(32 - BYTES_P_W) {rd_bytes_p_reg[BYTES_P_W-1]}}, rd_bytes_p_reg};

endmodule
