// Table window of the register slave: one slot read at a time into TBL_DATA.
`include "crs_defs.vh"

module crs_csr_table (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        command,        // accepted TBL_CMD write
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                31:0] write_value,    // table and slot fields only
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        busy,
    output wire [`CRS_TBL_DATA_W-1:0] data,
    output wire                        tbl_req_valid,
    input  wire                        tbl_req_ready,
    output wire [     `CRS_TBL_W-1:0] tbl_req_table,
    output wire [`CRS_TBL_SLOT_W-1:0] tbl_req_slot,
    input  wire                        tbl_rsp_valid,
    input  wire [`CRS_TBL_DATA_W-1:0] tbl_rsp_data
);

  localparam TBL_W = `CRS_TBL_W;
  localparam SLOT_W = `CRS_TBL_SLOT_W;
  localparam TBL_DATA_W = `CRS_TBL_DATA_W;
  localparam SLOT_LSB = 16;

  reg                  tbl_busy_reg;
  reg                  tbl_req_valid_reg;
  reg [     TBL_W-1:0] tbl_table_reg;
  reg [    SLOT_W-1:0] tbl_slot_reg;
  reg [TBL_DATA_W-1:0] tbl_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_busy_reg      <= 1'b0;
      tbl_req_valid_reg <= 1'b0;
      tbl_table_reg     <= {TBL_W{1'b0}};
      tbl_slot_reg      <= {SLOT_W{1'b0}};
      tbl_data_reg      <= {TBL_DATA_W{1'b0}};
    end else if (command) begin
      tbl_busy_reg      <= 1'b1;
      tbl_req_valid_reg <= 1'b1;
      tbl_table_reg     <= write_value[TBL_W-1:0];
      tbl_slot_reg      <= write_value[SLOT_LSB+:SLOT_W];
    end else begin
      if (tbl_req_ready) tbl_req_valid_reg <= 1'b0;
      if (tbl_busy_reg && tbl_rsp_valid) begin
        tbl_busy_reg <= 1'b0;
        tbl_data_reg <= tbl_rsp_data;
      end
    end
  end

  assign busy          = tbl_busy_reg;
  assign data          = tbl_data_reg;
  assign tbl_req_valid = tbl_req_valid_reg;
  assign tbl_req_table = tbl_table_reg;
  assign tbl_req_slot  = tbl_slot_reg;

endmodule
