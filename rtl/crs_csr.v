// AXI4-Lite register slave with configuration, event counters, the tick and interrupts.
`include "crs_defs.vh"

module crs_csr (
    input  wire                         clk,
    input  wire                         rst_n,
    // Address bits 1:0 and the protection attributes are ignored. Every access is to a whole
    // aligned word and every register is open to every master.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `CRS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                  2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [                 31:0] s_axil_wdata,
    input  wire [                  3:0] s_axil_wstrb,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    output wire [                  1:0] s_axil_bresp,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `CRS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                  2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    output wire [                 31:0] s_axil_rdata,
    output wire [                  1:0] s_axil_rresp,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    input  wire                         init_done,
    input  wire                         reboot_active,
    input  wire [`CRS_STASH_FILL_W-1:0] hist_stash_fill,
    input  wire [        `CRS_EV_N-1:0] ev,
    output wire [                 47:0] cfg_own_mac,
    output wire                         cfg_ring_on,
    output wire                         cfg_redbox_on,
    output wire [                  2:0] cfg_net_id,
    output wire [                  7:0] cfg_sup_da,
    output wire [     `CRS_STAMP_W-1:0] cfg_node_forget,
    output wire [     `CRS_STAMP_W-1:0] cfg_hist_forget,
    output wire [     `CRS_STAMP_W-1:0] cfg_proxy_forget,
    output wire [     `CRS_STAMP_W-1:0] cfg_reboot,
    output wire [     `CRS_STAMP_W-1:0] cfg_sup_interval,
    output wire [       `CRS_LEN_W-1:0] cfg_maxf_express,
    output wire [       `CRS_LEN_W-1:0] cfg_maxf_normal,
    output wire [     `CRS_QUOTA_W-1:0] cfg_quota_express,
    output wire [     `CRS_QUOTA_W-1:0] cfg_quota_normal,
    output wire                         tick,
    output wire                         irq
);

  // RESPONSES
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // ADDRESS MAP
  localparam ADDR_W = `CRS_AXIL_ADDR_W;
  localparam WORD_W = `CRS_AXIL_ADDR_W - 2;
  localparam [ADDR_W-1:0] COUNTER_BASE = `CRS_REG_COUNTER;
  localparam [WORD_W-1:0] COUNTER_BASE_WORD = COUNTER_BASE[ADDR_W-1:2];
  localparam COUNTER_INDEX_W = 7;

  // REGISTER WIDTHS AND RESET VALUES
  localparam STAMP_W = `CRS_STAMP_W;
  localparam LEN_W = `CRS_LEN_W;
  localparam QUOTA_W = `CRS_QUOTA_W;
  localparam IRQ_W = `CRS_IRQ_W;
  localparam TIMER_W = `CRS_TIMER_W;
  localparam [TIMER_W-1:0] RESET_TICK_LIMIT = `CRS_RST_TICK - 1;

  // COUNTER MAP
  // Index 7 of each input block, 6 and 7 of each output block and the global indices past the
  // lookup's slice have no event, so they get no counter and read 0.
  function counter_used;
    input integer number;
    begin
      if (number < `CRS_EV_OUT_BASE(0)) begin
        counter_used = (number % 16) != 7;
      end else if (number < `CRS_EV_GLOBAL_BASE) begin
        counter_used = ((number - `CRS_EV_OUT_BASE(0)) % 8) <= `CRS_EV_PRED_MISMATCH;
      end else begin
        counter_used = (number - `CRS_EV_GLOBAL_BASE) < `CRS_GEV_W;
      end
    end
  endfunction

  // WRITE CHANNEL
  reg                        aw_held_reg;
  reg  [         WORD_W-1:0] aw_word_reg;
  reg                        w_held_reg;
  reg  [               31:0] w_data_reg;
  reg  [                3:0] w_strb_reg;
  reg                        bvalid_reg;
  reg  [                1:0] bresp_reg;
  wire                       write_go;
  wire [         ADDR_W-1:0] write_addr;
  wire [               31:0] write_mask;
  reg                        write_ok;
  reg  [               31:0] write_old;
  wire [               31:0] write_value;

  // READ CHANNEL
  reg                        ar_held_reg;
  reg  [         WORD_W-1:0] ar_word_reg;
  reg                        rvalid_reg;
  reg  [               31:0] rdata_reg;
  reg  [                1:0] rresp_reg;
  wire [         ADDR_W-1:0] read_addr;
  wire [         WORD_W-1:0] counter_word;
  wire [COUNTER_INDEX_W-1:0] counter_index;
  wire                       counter_hit;
  reg  [               31:0] read_data;
  reg                        read_ok;

  // CONFIGURATION REGISTERS
  reg  [                1:0] mode_reg;
  reg  [               47:0] mac_reg;
  reg  [                2:0] net_id_reg;
  reg  [                7:0] sup_da_reg;
  reg  [        TIMER_W-1:0] tick_period_reg;
  reg  [        STAMP_W-1:0] node_forget_reg;
  reg  [        STAMP_W-1:0] hist_forget_reg;
  reg  [        STAMP_W-1:0] proxy_forget_reg;
  reg  [        STAMP_W-1:0] reboot_reg;
  reg  [        STAMP_W-1:0] sup_interval_reg;
  reg  [          LEN_W-1:0] maxf_express_reg;
  reg  [          LEN_W-1:0] maxf_normal_reg;
  reg  [        QUOTA_W-1:0] quota_express_reg;
  reg  [        QUOTA_W-1:0] quota_normal_reg;
  reg  [          IRQ_W-1:0] irq_enable_reg;

  // INTERRUPTS
  reg  [          IRQ_W-1:0] irq_status_reg;
  reg  [          IRQ_W-1:0] irq_set;
  wire [          IRQ_W-1:0] irq_clear;
  reg                        init_done_prev_reg;
  reg                        irq_reg;

  // EVENTS AND COUNTERS
  reg  [      `CRS_EV_N-1:0] ev_reg;
  wire [               31:0] counter_value      [0:`CRS_EV_N-1];

  // TICK
  reg  [        TIMER_W-1:0] tick_count_reg;
  reg  [        TIMER_W-1:0] tick_limit_reg;
  reg                        tick_reg;
  wire                       tick_due;

  // HANDSHAKES
  // Every ready is gated by rst_n so that no transfer is taken in the first cycle of a reset.
  assign s_axil_awready = rst_n && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready = rst_n && !w_held_reg && !bvalid_reg;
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
        bvalid_reg  <= 1'b1;
        bresp_reg   <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // WRITE DECODE
  assign write_addr = {aw_word_reg, 2'b00};
  assign write_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };

  always @* begin
    case (write_addr)
      `CRS_REG_MODE, `CRS_REG_MAC_LO, `CRS_REG_MAC_HI, `CRS_REG_NET_ID, `CRS_REG_SUP_DA,
      `CRS_REG_TICK, `CRS_REG_NODE_FORGET, `CRS_REG_HIST_FORGET, `CRS_REG_PROXY_FORGET,
      `CRS_REG_REBOOT, `CRS_REG_SUP_INTERVAL, `CRS_REG_MAXF_EXP, `CRS_REG_MAXF_NORM,
      `CRS_REG_QUOTA_EXP, `CRS_REG_QUOTA_NORM, `CRS_REG_IRQ_STATUS, `CRS_REG_IRQ_ENABLE:
      write_ok = 1'b1;
      default: write_ok = 1'b0;
    endcase
  end

  // REGISTER VIEWS
  wire [31:0] view_status = {30'd0, reboot_active, init_done};

  // HISTORY STASH FILL
  reg [`CRS_STASH_FILL_W-1:0] stash_fill_reg;
  reg [`CRS_STASH_FILL_W-1:0] stash_high_reg;  // high-water mark since reset

  always @(posedge clk) begin
    if (!rst_n) begin
      stash_fill_reg <= {`CRS_STASH_FILL_W{1'b0}};
      stash_high_reg <= {`CRS_STASH_FILL_W{1'b0}};
    end else begin
      stash_fill_reg <= hist_stash_fill;
      if (stash_fill_reg > stash_high_reg) stash_high_reg <= stash_fill_reg;
    end
  end

  wire [31:0] view_hist_stash = {20'd0, stash_high_reg, 4'd0, stash_fill_reg};
  wire [31:0] view_mode = {30'd0, mode_reg};
  wire [31:0] view_mac_lo = mac_reg[31:0];
  wire [31:0] view_mac_hi = {16'd0, mac_reg[47:32]};
  wire [31:0] view_net_id = {29'd0, net_id_reg};
  wire [31:0] view_sup_da = {24'd0, sup_da_reg};
  wire [31:0] view_node_forget = {{(32 - STAMP_W) {1'b0}}, node_forget_reg};
  wire [31:0] view_hist_forget = {{(32 - STAMP_W) {1'b0}}, hist_forget_reg};
  wire [31:0] view_proxy_forget = {{(32 - STAMP_W) {1'b0}}, proxy_forget_reg};
  wire [31:0] view_reboot = {{(32 - STAMP_W) {1'b0}}, reboot_reg};
  wire [31:0] view_sup_interval = {{(32 - STAMP_W) {1'b0}}, sup_interval_reg};
  wire [31:0] view_maxf_express = {{(32 - LEN_W) {1'b0}}, maxf_express_reg};
  wire [31:0] view_maxf_normal = {{(32 - LEN_W) {1'b0}}, maxf_normal_reg};
  wire [31:0] view_quota_express = {{(32 - QUOTA_W) {1'b0}}, quota_express_reg};
  wire [31:0] view_quota_normal = {{(32 - QUOTA_W) {1'b0}}, quota_normal_reg};
  wire [31:0] view_irq_status = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
  wire [31:0] view_irq_enable = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};

  // WRITE MERGE
  // Bytes without a strobe keep their value, so the addressed register is read back first.
  always @* begin
    case (write_addr)
      `CRS_REG_MODE: write_old = view_mode;
      `CRS_REG_MAC_LO: write_old = view_mac_lo;
      `CRS_REG_MAC_HI: write_old = view_mac_hi;
      `CRS_REG_NET_ID: write_old = view_net_id;
      `CRS_REG_SUP_DA: write_old = view_sup_da;
      `CRS_REG_TICK: write_old = tick_period_reg;
      `CRS_REG_NODE_FORGET: write_old = view_node_forget;
      `CRS_REG_HIST_FORGET: write_old = view_hist_forget;
      `CRS_REG_PROXY_FORGET: write_old = view_proxy_forget;
      `CRS_REG_REBOOT: write_old = view_reboot;
      `CRS_REG_SUP_INTERVAL: write_old = view_sup_interval;
      `CRS_REG_MAXF_EXP: write_old = view_maxf_express;
      `CRS_REG_MAXF_NORM: write_old = view_maxf_normal;
      `CRS_REG_QUOTA_EXP: write_old = view_quota_express;
      `CRS_REG_QUOTA_NORM: write_old = view_quota_normal;
      `CRS_REG_IRQ_ENABLE: write_old = view_irq_enable;
      default: write_old = 32'd0;
    endcase
  end

  assign write_value = (write_old & ~write_mask) | (w_data_reg & write_mask);

  // CONFIGURATION REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg          <= `CRS_RST_MODE;
      mac_reg           <= 48'd0;
      net_id_reg        <= 3'd0;
      sup_da_reg        <= `CRS_RST_SUP_DA;
      tick_period_reg   <= `CRS_RST_TICK;
      node_forget_reg   <= `CRS_RST_NODE_FORGET;
      hist_forget_reg   <= `CRS_RST_HIST_FORGET;
      proxy_forget_reg  <= `CRS_RST_PROXY_FORGET;
      reboot_reg        <= `CRS_RST_REBOOT;
      sup_interval_reg  <= `CRS_RST_SUP_INTERVAL;
      maxf_express_reg  <= `CRS_RST_MAXF;
      maxf_normal_reg   <= `CRS_RST_MAXF;
      quota_express_reg <= `CRS_RST_QUOTA_EXP;
      quota_normal_reg  <= `CRS_RST_QUOTA_NORM;
      irq_enable_reg    <= {IRQ_W{1'b0}};
    end else if (write_go) begin
      case (write_addr)
        `CRS_REG_MODE: mode_reg <= write_value[1:0];
        `CRS_REG_MAC_LO: mac_reg[31:0] <= write_value;
        `CRS_REG_MAC_HI: mac_reg[47:32] <= write_value[15:0];
        `CRS_REG_NET_ID: net_id_reg <= write_value[2:0];
        `CRS_REG_SUP_DA: sup_da_reg <= write_value[7:0];
        `CRS_REG_TICK: tick_period_reg <= write_value;
        `CRS_REG_NODE_FORGET: node_forget_reg <= write_value[STAMP_W-1:0];
        `CRS_REG_HIST_FORGET: hist_forget_reg <= write_value[STAMP_W-1:0];
        `CRS_REG_PROXY_FORGET: proxy_forget_reg <= write_value[STAMP_W-1:0];
        `CRS_REG_REBOOT: reboot_reg <= write_value[STAMP_W-1:0];
        `CRS_REG_SUP_INTERVAL: sup_interval_reg <= write_value[STAMP_W-1:0];
        `CRS_REG_MAXF_EXP: maxf_express_reg <= write_value[LEN_W-1:0];
        `CRS_REG_MAXF_NORM: maxf_normal_reg <= write_value[LEN_W-1:0];
        `CRS_REG_QUOTA_EXP: quota_express_reg <= write_value[QUOTA_W-1:0];
        `CRS_REG_QUOTA_NORM: quota_normal_reg <= write_value[QUOTA_W-1:0];
        `CRS_REG_IRQ_ENABLE: irq_enable_reg <= write_value[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  assign cfg_own_mac = mac_reg;
  assign cfg_ring_on = mode_reg[0];
  assign cfg_redbox_on = mode_reg[1];
  assign cfg_net_id = net_id_reg;
  assign cfg_sup_da = sup_da_reg;
  assign cfg_node_forget = node_forget_reg;
  assign cfg_hist_forget = hist_forget_reg;
  assign cfg_proxy_forget = proxy_forget_reg;
  assign cfg_reboot = reboot_reg;
  assign cfg_sup_interval = sup_interval_reg;
  assign cfg_maxf_express = maxf_express_reg;
  assign cfg_maxf_normal = maxf_normal_reg;
  assign cfg_quota_express = quota_express_reg;
  assign cfg_quota_normal = quota_normal_reg;

  // EVENT COUNTERS
  // Events are registered before the counters and the interrupt status, which keeps the 32-bit
  // adders off the event logic of the other units.
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_reg <= {`CRS_EV_N{1'b0}};
    end else begin
      ev_reg <= ev;
    end
  end

  genvar index;
  generate
    for (index = 0; index < `CRS_EV_N; index = index + 1) begin : g_counter
      if (counter_used(index)) begin : g_used
        reg [31:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= 32'd0;
          end else if (ev_reg[index]) begin
            count_reg <= count_reg + 32'd1;
          end
        end

        assign counter_value[index] = count_reg;
      end else begin : g_unused
        assign counter_value[index] = 32'd0;
      end
    end
  endgenerate

  // INTERRUPTS
  integer port;

  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`CRS_IRQ_TWIN_LOSS] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_TWIN_LOSS];
    irq_set[`CRS_IRQ_STASH_OVF] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_STASH_OVF];
    irq_set[`CRS_IRQ_NODE_REFUSED] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_NODE_REFUSED];
    irq_set[`CRS_IRQ_PROXY_REFUSED] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_PROXY_REFUSED];
    for (port = 0; port < `CRS_NPORTS; port = port + 1) begin
      irq_set[`CRS_IRQ_QUEUE_DROP] = irq_set[`CRS_IRQ_QUEUE_DROP] | ev_reg[
      `CRS_EV_OUT_BASE(port)
      +`CRS_EV_DROP_EXPRESS] | ev_reg[
      `CRS_EV_OUT_BASE(port)
      +`CRS_EV_DROP_NORMAL];
      irq_set[`CRS_IRQ_RX_ERROR] = irq_set[`CRS_IRQ_RX_ERROR] | ev_reg[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_RX_BAD_FCS] | ev_reg[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_RX_SIZE_ERR] | ev_reg[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_RX_TRUNC];
    end
    irq_set[`CRS_IRQ_INIT_DONE] = init_done && !init_done_prev_reg;
  end

  assign irq_clear = (write_go && (write_addr == `CRS_REG_IRQ_STATUS)) ?
      w_data_reg[IRQ_W-1:0] & write_mask[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg     <= {IRQ_W{1'b0}};
      init_done_prev_reg <= 1'b0;
      irq_reg            <= 1'b0;
    end else begin
      irq_status_reg     <= (irq_status_reg & ~irq_clear) | irq_set;
      init_done_prev_reg <= init_done;
      irq_reg            <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

  // TICK
  // The count is compared with the limit by greater-or-equal, so a period written below the
  // current count gives a tick at once instead of waiting for the count to wrap.
  assign tick_due = tick_count_reg >= tick_limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= {TIMER_W{1'b0}};
      tick_limit_reg <= RESET_TICK_LIMIT;
      tick_reg       <= 1'b0;
    end else begin
      tick_count_reg <= tick_due ? {TIMER_W{1'b0}} : tick_count_reg + 1'b1;
      tick_limit_reg <= (tick_period_reg <= 1) ? {TIMER_W{1'b0}} : tick_period_reg - 1'b1;
      tick_reg       <= tick_due;
    end
  end

  assign tick = tick_reg;

  // READ ACCEPT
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
        ar_held_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        rdata_reg   <= read_data;
        rresp_reg   <= read_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // READ DECODE
  assign read_addr = {ar_word_reg, 2'b00};
  assign counter_word = ar_word_reg - COUNTER_BASE_WORD;
  assign counter_index = counter_word[COUNTER_INDEX_W-1:0];
  assign counter_hit = counter_word < `CRS_EV_N;

  always @* begin
    read_ok = 1'b1;
    case (read_addr)
      `CRS_REG_ID: read_data = `CRS_ID_VALUE;
      `CRS_REG_VERSION: read_data = `CRS_VERSION_VALUE;
      `CRS_REG_STATUS: read_data = view_status;
      `CRS_REG_MODE: read_data = view_mode;
      `CRS_REG_MAC_LO: read_data = view_mac_lo;
      `CRS_REG_MAC_HI: read_data = view_mac_hi;
      `CRS_REG_NET_ID: read_data = view_net_id;
      `CRS_REG_SUP_DA: read_data = view_sup_da;
      `CRS_REG_TICK: read_data = tick_period_reg;
      `CRS_REG_NODE_FORGET: read_data = view_node_forget;
      `CRS_REG_HIST_FORGET: read_data = view_hist_forget;
      `CRS_REG_PROXY_FORGET: read_data = view_proxy_forget;
      `CRS_REG_REBOOT: read_data = view_reboot;
      `CRS_REG_SUP_INTERVAL: read_data = view_sup_interval;
      `CRS_REG_HIST_STASH: read_data = view_hist_stash;
      `CRS_REG_MAXF_EXP: read_data = view_maxf_express;
      `CRS_REG_MAXF_NORM: read_data = view_maxf_normal;
      `CRS_REG_QUOTA_EXP: read_data = view_quota_express;
      `CRS_REG_QUOTA_NORM: read_data = view_quota_normal;
      `CRS_REG_IRQ_STATUS: read_data = view_irq_status;
      `CRS_REG_IRQ_ENABLE: read_data = view_irq_enable;
      default: begin
        read_data = counter_hit ? counter_value[counter_index] : 32'd0;
        read_ok   = counter_hit;
      end
    endcase
  end

endmodule
