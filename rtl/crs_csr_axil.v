// AXI4-Lite channels of the register slave, one write and one read in flight.
`include "crs_defs.vh"

module crs_csr_axil (
    input  wire                        clk,
    input  wire                        rst_n,
    // Address bits 1:0 and the protection attributes are ignored. Every access is to a whole
    // aligned word and every register is open to every master.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CRS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CRS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire                        write_go,          // address and data held
    output wire [`CRS_AXIL_ADDR_W-1:0] write_addr,
    output wire [                31:0] write_data,
    output wire [                 3:0] write_strb,
    input  wire                        write_ok,
    input  wire                        response_hold,     // with write_go, answer later
    input  wire                        response_release,
    input  wire                        write_stall,
    output wire                        read_held,
    output wire [`CRS_AXIL_ADDR_W-1:0] read_addr,
    input  wire                        read_ready,
    input  wire [                31:0] read_data,
    input  wire                        read_ok
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam ADDR_W = `CRS_AXIL_ADDR_W;
  localparam WORD_W = `CRS_AXIL_ADDR_W - 2;

  // WRITE CHANNEL
  reg              aw_held_reg;
  reg [WORD_W-1:0] aw_word_reg;
  reg              w_held_reg;
  reg [      31:0] w_data_reg;
  reg [       3:0] w_strb_reg;
  reg              bvalid_reg;
  reg [       1:0] bresp_reg;

  // READ CHANNEL
  reg              ar_held_reg;
  reg [WORD_W-1:0] ar_word_reg;
  reg              rvalid_reg;
  reg [      31:0] rdata_reg;
  reg [       1:0] rresp_reg;

  // HANDSHAKES
  // Every ready is gated by rst_n so that no transfer is taken in the first cycle of a reset.
  assign s_axil_awready = rst_n && !aw_held_reg && !bvalid_reg && !write_stall;
  assign s_axil_wready = rst_n && !w_held_reg && !bvalid_reg && !write_stall;
  assign s_axil_arready = rst_n && !ar_held_reg && !rvalid_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  // WRITE ACCEPT
  // A write is applied in the cycle after both its address and data are held, and a read samples
  // in the cycle after its address is held. A read accepted in the same cycle as a write to the
  // same register therefore returns the old value.
  assign write_go = aw_held_reg && w_held_reg;
  assign write_addr = {aw_word_reg, 2'b00};
  assign write_data = w_data_reg;
  assign write_strb = w_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      aw_word_reg <= {WORD_W{1'b0}};
      w_held_reg  <= 1'b0;
      w_data_reg  <= 32'd0;
      w_strb_reg  <= 4'd0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_word_reg <= s_axil_awaddr[ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (write_go) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= !response_hold;
        bresp_reg   <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (response_release) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // READ ACCEPT
  assign read_held = ar_held_reg;
  assign read_addr = {ar_word_reg, 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held_reg <= 1'b0;
      ar_word_reg <= {WORD_W{1'b0}};
      rvalid_reg  <= 1'b0;
      rdata_reg   <= 32'd0;
      rresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_reg <= 1'b1;
        ar_word_reg <= s_axil_araddr[ADDR_W-1:2];
      end
      if (ar_held_reg) begin
        if (read_ready) begin
          ar_held_reg <= 1'b0;
          rvalid_reg  <= 1'b1;
          rdata_reg   <= read_data;
          rresp_reg   <= read_ok ? RESP_OKAY : RESP_SLVERR;
        end
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

endmodule
