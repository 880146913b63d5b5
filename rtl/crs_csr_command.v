// Command register of the rule or policer staging, an index and one action bit.
`include "crs_defs.vh"

module crs_csr_command #(
    parameter [`CRS_AXIL_ADDR_W-1:0] ADDRESS    = `CRS_REG_RULE_CMD,
    parameter                        ACTION_BIT = `CRS_RULE_CMD_COMMIT
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        write_go,
    input  wire                        write_ok,
    input  wire                        write_any_byte,
    input  wire [`CRS_AXIL_ADDR_W-1:0] write_addr,
    // Only the index field and the action bit are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                31:0] write_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [     `CRS_RULE_W-1:0] index,
    output wire                        action,          // commit or write bit as last written
    output wire                        action_valid,    // one cycle after the command
    output wire                        load             // with write_go, a load starts
);

  localparam RULE_W = `CRS_RULE_W;

  // A command is taken from the register value after the byte merge. A write with no strobe
  // starts nothing, and a refused write starts nothing either.
  wire              command_write = write_go && write_ok && (write_addr == ADDRESS);
  wire              command_go = command_write && write_any_byte;

  reg  [RULE_W-1:0] index_reg;
  reg               action_reg;
  reg               action_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg        <= {RULE_W{1'b0}};
      action_reg       <= 1'b0;
      action_valid_reg <= 1'b0;
    end else begin
      action_valid_reg <= command_go && write_value[ACTION_BIT];
      if (command_write) begin
        index_reg  <= write_value[RULE_W-1:0];
        action_reg <= write_value[ACTION_BIT];
      end
    end
  end

  assign index = index_reg;
  assign action = action_reg;
  assign action_valid = action_valid_reg;
  assign load = command_go && !write_value[ACTION_BIT];

endmodule
