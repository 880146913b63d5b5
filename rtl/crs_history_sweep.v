// Aging sweep of the history ways.
`include "crs_defs.vh"

module crs_history_sweep #(
    parameter WAYS  = `CRS_WAYS,
    parameter ROWS  = 256,
    parameter ROW_W = 8,
    parameter WAY_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire init_busy,
    input wire ram_idle,
    input wire s2_valid,
    input wire s3_valid,
    input wire [WAYS-1:0] sweep_stale,  // valid and stale, not written since the read

    input wire             way_write,
    input wire [WAY_W-1:0] write_way,
    input wire [ROW_W-1:0] write_row,

    output wire             sweep_read,
    output wire [ WAYS-1:0] sweep_write,
    output wire [ROW_W-1:0] sweep_row,
    output wire             sweep_due
);

  localparam integer ROW_LAST = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = ROW_LAST[ROW_W-1:0];

  // Relocation gives way once the sweep has waited SWEEP_WAIT cycles for its
  // row, because relocations in every idle slot would starve it for good.
  localparam SWEEP_WAIT = 16;
  localparam WAIT_W = $clog2(SWEEP_WAIT + 1);

  // SWEEP SLOTS
  // The sweep reads only when no op needs the read data held, and writes only
  // when no op sits between its read and its bypass check, so it never hides
  // behind the bypass.
  localparam SWEEP_READ = 2'd0;
  localparam SWEEP_CHECK = 2'd1;
  localparam SWEEP_WRITE = 2'd2;

  reg [1:0] sweep_state_reg;
  reg [ROW_W-1:0] sweep_row_reg;
  reg [WAYS-1:0] sweep_kill_reg;  // stale ways still to invalidate
  reg [WAYS-1:0] sweep_cancel;
  reg [WAIT_W-1:0] sweep_wait_reg;
  reg [ROW_W-1:0] sweep_row_next;

  wire sweep_slot = (sweep_state_reg == SWEEP_WRITE) && ram_idle && !s2_valid && !s3_valid;

  assign sweep_due   = sweep_wait_reg == SWEEP_WAIT[WAIT_W-1:0];
  assign sweep_read  = (sweep_state_reg == SWEEP_READ) && ram_idle && !s2_valid;
  assign sweep_write = {WAYS{sweep_slot}} & sweep_kill_reg & ~sweep_cancel;
  assign sweep_row   = sweep_row_reg;

  // AGING SWEEP
  always @(*) begin : b_sweep
    integer w;
    sweep_row_next = (sweep_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : sweep_row_reg + 1'b1;
    for (w = 0; w < WAYS; w = w + 1) begin
      sweep_cancel[w] = way_write && (write_way == w[WAY_W-1:0]) && (write_row == sweep_row_reg);
    end
  end

  wire sweep_step = (sweep_state_reg == SWEEP_CHECK) ? !(|(sweep_stale & ~sweep_cancel)) :
      (sweep_state_reg == SWEEP_WRITE) && (sweep_slot || !(|(sweep_kill_reg & ~sweep_cancel)));

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_state_reg <= SWEEP_READ;
      sweep_row_reg   <= {ROW_W{1'b0}};
      sweep_kill_reg  <= {WAYS{1'b0}};
    end else begin
      case (sweep_state_reg)
        SWEEP_READ: begin
          if (sweep_read) sweep_state_reg <= SWEEP_CHECK;
        end
        SWEEP_CHECK: begin
          sweep_kill_reg  <= sweep_stale & ~sweep_cancel;
          sweep_state_reg <= sweep_step ? SWEEP_READ : SWEEP_WRITE;
        end
        default: begin
          sweep_kill_reg <= sweep_kill_reg & ~sweep_cancel;
          if (sweep_step) sweep_state_reg <= SWEEP_READ;
        end
      endcase
      if (sweep_step) sweep_row_reg <= sweep_row_next;
    end
  end

  // cycles the sweep has waited for its current row
  always @(posedge clk) begin
    if (!rst_n || init_busy || sweep_step) begin
      sweep_wait_reg <= {WAIT_W{1'b0}};
    end else if (!sweep_due) begin
      sweep_wait_reg <= sweep_wait_reg + 1'b1;
    end
  end

endmodule
