// Clock gate wrapper around the ASAP7 integrated clock gate cell.
module crs_clock_gate (
    input  wire clk,
    input  wire enable,
    output wire gated_clk
);

  ICGx1_ASAP7_75t_R u_cell (
      .GCLK(gated_clk),
      .ENA (enable),
      .SE  (1'b0),
      .CLK (clk)
  );

endmodule
