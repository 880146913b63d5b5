// Port shell of the 256x32 macro, the same black box on both sides.
(* blackbox *)
module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule
