// REGISTER BUS
logic [`CRS_AXIL_ADDR_W-1:0] axil_awaddr;
logic [                 2:0] axil_awprot;
logic                        axil_awvalid;
logic                        axil_awready;
logic [                31:0] axil_wdata;
logic [                 3:0] axil_wstrb;
logic                        axil_wvalid;
logic                        axil_wready;
logic [                 1:0] axil_bresp;
logic                        axil_bvalid;
logic                        axil_bready;
logic [`CRS_AXIL_ADDR_W-1:0] axil_araddr;
logic [                 2:0] axil_arprot;
logic                        axil_arvalid;
logic                        axil_arready;
logic [                31:0] axil_rdata;
logic [                 1:0] axil_rresp;
logic                        axil_rvalid;
logic                        axil_rready;

crs_axil_master #(
    .ADDR_W(`CRS_AXIL_ADDR_W)
) u_axil (
    .clk      (clk),
    .rst_n    (rst_n),
    .m_awaddr (axil_awaddr),
    .m_awprot (axil_awprot),
    .m_awvalid(axil_awvalid),
    .m_awready(axil_awready),
    .m_wdata  (axil_wdata),
    .m_wstrb  (axil_wstrb),
    .m_wvalid (axil_wvalid),
    .m_wready (axil_wready),
    .m_bresp  (axil_bresp),
    .m_bvalid (axil_bvalid),
    .m_bready (axil_bready),
    .m_araddr (axil_araddr),
    .m_arprot (axil_arprot),
    .m_arvalid(axil_arvalid),
    .m_arready(axil_arready),
    .m_rdata  (axil_rdata),
    .m_rresp  (axil_rresp),
    .m_rvalid (axil_rvalid),
    .m_rready (axil_rready)
);
