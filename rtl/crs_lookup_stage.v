// Frame fields that the lookup pipeline carries unchanged from one stage to the next.
`include "crs_defs.vh"

module crs_lookup_stage (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [`CRS_PORT_W-1:0] in_port,
    input  wire                   in_header,
    input  wire [           15:0] in_seq,
    input  wire                   in_hsr,
    input  wire                   in_sup,
    input  wire                   in_mcast,
    input  wire                   in_ring_on,
    input  wire                   in_redbox_on,
    input  wire                   in_reboot,
    input  wire                   in_da_own,
    input  wire                   in_sa_own,
    input  wire                   in_net_match,
    input  wire [ `CRS_DIR_W-1:0] in_refused,
    output reg                    out_valid,
    output reg  [`CRS_PORT_W-1:0] out_port,
    output reg                    out_header,
    output reg  [           15:0] out_seq,
    output reg                    out_hsr,
    output reg                    out_sup,
    output reg                    out_mcast,
    output reg                    out_ring_on,
    output reg                    out_redbox_on,
    output reg                    out_reboot,
    output reg                    out_da_own,
    output reg                    out_sa_own,
    output reg                    out_net_match,
    output reg  [ `CRS_DIR_W-1:0] out_refused
);

  always @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      out_port      <= in_port;
      out_header    <= in_header;
      out_seq       <= in_seq;
      out_hsr       <= in_hsr;
      out_sup       <= in_sup;
      out_mcast     <= in_mcast;
      out_ring_on   <= in_ring_on;
      out_redbox_on <= in_redbox_on;
      out_reboot    <= in_reboot;
      out_da_own    <= in_da_own;
      out_sa_own    <= in_sa_own;
      out_net_match <= in_net_match;
      out_refused   <= in_refused;
    end
  end

endmodule
