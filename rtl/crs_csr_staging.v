// Rule and policer staging registers with their commit, write and load commands.
`include "crs_defs.vh"

module crs_csr_staging (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         write_go,
    input  wire                         write_ok,
    input  wire                         write_any_byte,
    input  wire [ `CRS_AXIL_ADDR_W-1:0] write_addr,
    input  wire [                 31:0] write_value,
    output wire                         load_start,       // with write_go
    output wire                         load_busy,
    output wire                         load_done,
    output wire                         rule_wr_valid,
    output wire [      `CRS_RULE_W-1:0] rule_wr_index,
    output wire [       `CRS_KEY_W-1:0] rule_wr_value,
    output wire [       `CRS_KEY_W-1:0] rule_wr_mask,
    output wire [       `CRS_ACT_W-1:0] rule_wr_action,
    output wire                         rule_commit,      // RULE_CMD bit 8
    output wire [      `CRS_RULE_W-1:0] rule_rd_index,
    input  wire [       `CRS_KEY_W-1:0] rule_rd_value,
    input  wire [       `CRS_KEY_W-1:0] rule_rd_mask,
    input  wire [       `CRS_ACT_W-1:0] rule_rd_action,
    output wire                         pol_wr_valid,
    output wire [      `CRS_RULE_W-1:0] pol_wr_index,
    output wire [ `CRS_POL_DEPTH_W-1:0] pol_wr_sigma,
    output wire [  `CRS_POL_RATE_W-1:0] pol_wr_rho,
    output wire [  `CRS_POL_RATE_W-1:0] pol_wr_peak,
    output wire                         pol_write,        // POL_CMD bit 8
    output wire [                 31:0] pol_level_c,
    output wire [                 31:0] pol_level_p,
    output wire [      `CRS_RULE_W-1:0] pol_rd_index,
    input  wire [ `CRS_POL_DEPTH_W-1:0] pol_rd_sigma,
    input  wire [  `CRS_POL_RATE_W-1:0] pol_rd_rho,
    input  wire [  `CRS_POL_RATE_W-1:0] pol_rd_peak,
    input  wire [                 31:0] pol_rd_level_c,
    input  wire [                 31:0] pol_rd_level_p
);

  localparam ADDR_W = `CRS_AXIL_ADDR_W;
  localparam ACT_W = `CRS_ACT_W;
  localparam KEY_W = `CRS_KEY_W;
  localparam DEPTH_W = `CRS_POL_DEPTH_W;
  localparam RATE_W = `CRS_POL_RATE_W;
  localparam [ACT_W-1:0] ACT_FIELDS = 13'h1FF1;  // bits 3:1 unused
  localparam [ADDR_W-1:0] REG_RULE_VALUE0 = `CRS_REG_RULE_VALUE;
  localparam [ADDR_W-1:0] REG_RULE_VALUE1 = `CRS_REG_RULE_VALUE + 12'h4;
  localparam [ADDR_W-1:0] REG_RULE_VALUE2 = `CRS_REG_RULE_VALUE + 12'h8;
  localparam [ADDR_W-1:0] REG_RULE_VALUE3 = `CRS_REG_RULE_VALUE + 12'hC;
  localparam [ADDR_W-1:0] REG_RULE_MASK0 = `CRS_REG_RULE_MASK;
  localparam [ADDR_W-1:0] REG_RULE_MASK1 = `CRS_REG_RULE_MASK + 12'h4;
  localparam [ADDR_W-1:0] REG_RULE_MASK2 = `CRS_REG_RULE_MASK + 12'h8;
  localparam [ADDR_W-1:0] REG_RULE_MASK3 = `CRS_REG_RULE_MASK + 12'hC;

  // COMMANDS
  wire rule_load;
  wire pol_load;

  crs_csr_command #(
      .ADDRESS   (`CRS_REG_RULE_CMD),
      .ACTION_BIT(`CRS_RULE_CMD_COMMIT)
  ) u_rule_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_go      (write_go),
      .write_ok      (write_ok),
      .write_any_byte(write_any_byte),
      .write_addr    (write_addr),
      .write_value   (write_value),
      .index         (rule_wr_index),
      .action        (rule_commit),
      .action_valid  (rule_wr_valid),
      .load          (rule_load)
  );

  crs_csr_command #(
      .ADDRESS   (`CRS_REG_POL_CMD),
      .ACTION_BIT(`CRS_POL_CMD_WRITE)
  ) u_pol_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_go      (write_go),
      .write_ok      (write_ok),
      .write_any_byte(write_any_byte),
      .write_addr    (write_addr),
      .write_value   (write_value),
      .index         (pol_wr_index),
      .action        (pol_write),
      .action_valid  (pol_wr_valid),
      .load          (pol_load)
  );

  assign rule_rd_index = rule_wr_index;
  assign pol_rd_index  = pol_wr_index;

  // LOAD
  // The classifier and the policers register their read-back, so the staging registers take it
  // two cycles after the index moves. The write response waits for them.
  reg [1:0] load_stage_reg;
  reg       load_policer_reg;

  assign load_start = rule_load || pol_load;
  assign load_busy  = |load_stage_reg;
  assign load_done  = load_stage_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      load_stage_reg   <= 2'b00;
      load_policer_reg <= 1'b0;
    end else begin
      load_stage_reg <= {load_stage_reg[0], load_start};
      if (load_start) load_policer_reg <= pol_load;
    end
  end

  // RULE STAGING
  reg [KEY_W-1:0] rule_value_reg;
  reg [KEY_W-1:0] rule_mask_reg;
  reg [ACT_W-1:0] rule_action_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rule_value_reg  <= {KEY_W{1'b0}};
      rule_mask_reg   <= {KEY_W{1'b0}};
      rule_action_reg <= {ACT_W{1'b0}};
    end else if (load_done && !load_policer_reg) begin
      rule_value_reg  <= rule_rd_value;
      rule_mask_reg   <= rule_rd_mask;
      rule_action_reg <= rule_rd_action & ACT_FIELDS;
    end else if (write_go) begin
      case (write_addr)
        REG_RULE_VALUE0: rule_value_reg[31:0] <= write_value;
        REG_RULE_VALUE1: rule_value_reg[63:32] <= write_value;
        REG_RULE_VALUE2: rule_value_reg[95:64] <= write_value;
        REG_RULE_VALUE3: rule_value_reg[127:96] <= write_value;
        REG_RULE_MASK0: rule_mask_reg[31:0] <= write_value;
        REG_RULE_MASK1: rule_mask_reg[63:32] <= write_value;
        REG_RULE_MASK2: rule_mask_reg[95:64] <= write_value;
        REG_RULE_MASK3: rule_mask_reg[127:96] <= write_value;
        `CRS_REG_RULE_ACTION: rule_action_reg <= write_value[ACT_W-1:0] & ACT_FIELDS;
        default: ;
      endcase
    end
  end

  assign rule_wr_value  = rule_value_reg;
  assign rule_wr_mask   = rule_mask_reg;
  assign rule_wr_action = rule_action_reg;

  // POLICER STAGING
  reg [DEPTH_W-1:0] pol_sigma_reg;
  reg [ RATE_W-1:0] pol_rho_reg;
  reg [ RATE_W-1:0] pol_peak_reg;
  reg [       31:0] pol_level_c_reg;
  reg [       31:0] pol_level_p_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pol_sigma_reg   <= {DEPTH_W{1'b0}};
      pol_rho_reg     <= {RATE_W{1'b0}};
      pol_peak_reg    <= {RATE_W{1'b0}};
      pol_level_c_reg <= 32'd0;
      pol_level_p_reg <= 32'd0;
    end else if (load_done && load_policer_reg) begin
      pol_sigma_reg   <= pol_rd_sigma;
      pol_rho_reg     <= pol_rd_rho;
      pol_peak_reg    <= pol_rd_peak;
      pol_level_c_reg <= pol_rd_level_c;
      pol_level_p_reg <= pol_rd_level_p;
    end else if (write_go) begin
      case (write_addr)
        `CRS_REG_POL_SIGMA: pol_sigma_reg <= write_value[DEPTH_W-1:0];
        `CRS_REG_POL_RHO: pol_rho_reg <= write_value[RATE_W-1:0];
        `CRS_REG_POL_PEAK: pol_peak_reg <= write_value[RATE_W-1:0];
        default: ;
      endcase
    end
  end

  assign pol_wr_sigma = pol_sigma_reg;
  assign pol_wr_rho   = pol_rho_reg;
  assign pol_wr_peak  = pol_peak_reg;
  assign pol_level_c  = pol_level_c_reg;
  assign pol_level_p  = pol_level_p_reg;

endmodule
