// Four-port crossbar on a fixed Latin-square calendar.
`include "crs_defs.vh"

module crs_xbar (
    input  wire                               clk,
    input  wire                               rst_n,
    output wire [           `CRS_PHASE_W-1:0] phase,
    input  wire [            `CRS_NPORTS-1:0] in_valid,
    input  wire [  `CRS_NPORTS*`CRS_XW_W-1:0] in_data,
    output wire [            `CRS_NPORTS-1:0] out_valid,
    output wire [  `CRS_NPORTS*`CRS_XW_W-1:0] out_data,
    output wire [`CRS_NPORTS*`CRS_PORT_W-1:0] out_src
);

  // CALENDAR
  reg [`CRS_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`CRS_PHASE_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  assign phase = phase_reg;

  // OUTPUT REGISTERS
  reg [`CRS_NPORTS-1:0] out_valid_reg;
  reg [`CRS_NPORTS*`CRS_XW_W-1:0] out_data_reg;
  reg [`CRS_NPORTS*`CRS_PORT_W-1:0] out_src_reg;

  genvar out;
  generate
    for (out = 0; out < `CRS_NPORTS; out = out + 1) begin : g_out
      wire [`CRS_PORT_W-1:0] src = out[`CRS_PORT_W-1:0] - phase_reg;

      // An input facing itself has nothing to send, so phase 0 carries no word.
      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg[out] <= 1'b0;
          out_src_reg[out*`CRS_PORT_W+:`CRS_PORT_W] <= {`CRS_PORT_W{1'b0}};
        end else begin
          out_valid_reg[out] <= in_valid[src] && (phase_reg != {`CRS_PHASE_W{1'b0}});
          out_src_reg[out*`CRS_PORT_W+:`CRS_PORT_W] <= src;
        end
      end

      always @(posedge clk) begin
        out_data_reg[out*`CRS_XW_W+:`CRS_XW_W] <= in_data[src*`CRS_XW_W+:`CRS_XW_W];
      end
    end
  endgenerate

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign out_src   = out_src_reg;

endmodule
