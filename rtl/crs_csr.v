// AXI4-Lite register slave with configuration, staging, table windows, counters and interrupts.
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
    output wire [       `CRS_ACT_W-1:0] cfg_default_action,
    output wire                         rule_wr_valid,
    output wire [      `CRS_RULE_W-1:0] rule_wr_index,
    output wire [       `CRS_KEY_W-1:0] rule_wr_value,
    output wire [       `CRS_KEY_W-1:0] rule_wr_mask,
    output wire [       `CRS_ACT_W-1:0] rule_wr_action,
    output wire [      `CRS_RULE_W-1:0] rule_rd_index,
    input  wire [       `CRS_KEY_W-1:0] rule_rd_value,
    input  wire [       `CRS_KEY_W-1:0] rule_rd_mask,
    input  wire [       `CRS_ACT_W-1:0] rule_rd_action,
    output wire                         pol_wr_valid,
    output wire [      `CRS_RULE_W-1:0] pol_wr_index,
    output wire [ `CRS_POL_DEPTH_W-1:0] pol_wr_sigma,
    output wire [  `CRS_POL_RATE_W-1:0] pol_wr_rho,
    output wire [  `CRS_POL_RATE_W-1:0] pol_wr_peak,
    output wire [      `CRS_RULE_W-1:0] pol_rd_index,
    input  wire [ `CRS_POL_DEPTH_W-1:0] pol_rd_sigma,
    input  wire [  `CRS_POL_RATE_W-1:0] pol_rd_rho,
    input  wire [  `CRS_POL_RATE_W-1:0] pol_rd_peak,
    input  wire [                 31:0] pol_rd_level_c,
    input  wire [                 31:0] pol_rd_level_p,
    input  wire                         rule_hit_valid,
    input  wire [      `CRS_RULE_W-1:0] rule_hit_index,
    input  wire                         rule_hit_policed,
    input  wire                         rule_bytes_valid,
    input  wire [      `CRS_RULE_W-1:0] rule_bytes_index,
    input  wire [       `CRS_LEN_W-1:0] rule_bytes_len,
    output wire                         tbl_req_valid,
    input  wire                         tbl_req_ready,
    output wire [       `CRS_TBL_W-1:0] tbl_req_table,
    output wire [  `CRS_TBL_SLOT_W-1:0] tbl_req_slot,
    input  wire                         tbl_rsp_valid,
    input  wire [  `CRS_TBL_DATA_W-1:0] tbl_rsp_data,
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
  localparam [ADDR_W-1:0] TBL_DATA_BASE = `CRS_REG_TBL_DATA;
  localparam [WORD_W-1:0] TBL_DATA_BASE_WORD = TBL_DATA_BASE[ADDR_W-1:2];
  localparam TBL_DATA_INDEX_W = 4;
  localparam [ADDR_W-1:0] RULE_COUNTER_BASE = `CRS_REG_RULE_COUNTERS;
  localparam [WORD_W-1:0] RULE_COUNTER_BASE_WORD = RULE_COUNTER_BASE[ADDR_W-1:2];
  localparam RULE_COUNTER_WORDS = `CRS_RULES * 4;
  localparam [1:0] RULE_COUNTER_UNUSED_WORD = 2'd3;
  localparam [ADDR_W-1:0] REG_RULE_VALUE0 = `CRS_REG_RULE_VALUE;
  localparam [ADDR_W-1:0] REG_RULE_VALUE1 = `CRS_REG_RULE_VALUE + 12'h4;
  localparam [ADDR_W-1:0] REG_RULE_VALUE2 = `CRS_REG_RULE_VALUE + 12'h8;
  localparam [ADDR_W-1:0] REG_RULE_VALUE3 = `CRS_REG_RULE_VALUE + 12'hC;
  localparam [ADDR_W-1:0] REG_RULE_MASK0 = `CRS_REG_RULE_MASK;
  localparam [ADDR_W-1:0] REG_RULE_MASK1 = `CRS_REG_RULE_MASK + 12'h4;
  localparam [ADDR_W-1:0] REG_RULE_MASK2 = `CRS_REG_RULE_MASK + 12'h8;
  localparam [ADDR_W-1:0] REG_RULE_MASK3 = `CRS_REG_RULE_MASK + 12'hC;

  // REGISTER WIDTHS AND RESET VALUES
  localparam STAMP_W = `CRS_STAMP_W;
  localparam LEN_W = `CRS_LEN_W;
  localparam QUOTA_W = `CRS_QUOTA_W;
  localparam IRQ_W = `CRS_IRQ_W;
  localparam TIMER_W = `CRS_TIMER_W;
  localparam ACT_W = `CRS_ACT_W;
  localparam RULE_W = `CRS_RULE_W;
  localparam KEY_W = `CRS_KEY_W;
  localparam DEPTH_W = `CRS_POL_DEPTH_W;
  localparam RATE_W = `CRS_POL_RATE_W;
  localparam TBL_W = `CRS_TBL_W;
  localparam SLOT_W = `CRS_TBL_SLOT_W;
  localparam TBL_DATA_W = `CRS_TBL_DATA_W;
  localparam [TIMER_W-1:0] RESET_TICK_LIMIT = `CRS_RST_TICK - 1;
  localparam SLOT_LSB = 16;
  localparam [ACT_W-1:0] ACT_FIELDS = 13'h1FF1;  // bits 3:1 unused

  // COUNTER MAP
  // Indices 6 and 7 of each output block and the global indices past the lookup's slice have no
  // event, so they get no counter and read 0 without a RAM access.
  localparam CNT_ADDR_W = `CRS_CNT_ADDR_W;
  localparam [COUNTER_INDEX_W-1:0] OUTPUT_FIRST = `CRS_EV_OUT_BASE(0);
  localparam [COUNTER_INDEX_W-1:0] GLOBAL_FIRST = `CRS_EV_GLOBAL_BASE;
  localparam [COUNTER_INDEX_W-1:0] GLOBAL_END = `CRS_EV_GLOBAL_BASE + `CRS_GEV_W;
  localparam [2:0] OUTPUT_LAST_KIND = `CRS_EV_PRED_MISMATCH;

  function counter_used;
    input [COUNTER_INDEX_W-1:0] number;
    begin
      if (number < OUTPUT_FIRST) begin
        counter_used = 1'b1;
      end else if (number < GLOBAL_FIRST) begin
        counter_used = number[2:0] <= OUTPUT_LAST_KIND;
      end else begin
        counter_used = number < GLOBAL_END;
      end
    end
  endfunction

  // WRITE CHANNEL
  reg aw_held_reg;
  reg [WORD_W-1:0] aw_word_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;
  wire write_go;
  wire [ADDR_W-1:0] write_addr;
  wire [31:0] write_mask;
  wire write_any_byte;
  reg write_ok;
  reg [31:0] write_old;
  wire [31:0] write_value;

  // READ CHANNEL
  reg ar_held_reg;
  reg [WORD_W-1:0] ar_word_reg;
  reg rvalid_reg;
  reg [31:0] rdata_reg;
  reg [1:0] rresp_reg;
  wire [ADDR_W-1:0] read_addr;
  wire [WORD_W-1:0] counter_word;
  wire [COUNTER_INDEX_W-1:0] counter_index;
  wire counter_hit;
  wire [WORD_W-1:0] tbl_data_word;
  wire [TBL_DATA_INDEX_W-1:0] tbl_data_index;
  wire tbl_data_hit;
  wire [WORD_W-1:0] rule_counter_word;
  wire rule_counter_hit;
  wire event_counter_hit;
  wire counter_read;
  wire [CNT_ADDR_W-1:0] counter_address;
  wire counter_read_done;
  wire [31:0] counter_read_value;
  reg [31:0] read_data;
  reg read_ok;

  // CONFIGURATION REGISTERS
  reg [1:0] mode_reg;
  reg [47:0] mac_reg;
  reg [2:0] net_id_reg;
  reg [7:0] sup_da_reg;
  reg [TIMER_W-1:0] tick_period_reg;
  reg [STAMP_W-1:0] node_forget_reg;
  reg [STAMP_W-1:0] hist_forget_reg;
  reg [STAMP_W-1:0] proxy_forget_reg;
  reg [STAMP_W-1:0] reboot_reg;
  reg [STAMP_W-1:0] sup_interval_reg;
  reg [LEN_W-1:0] maxf_express_reg;
  reg [LEN_W-1:0] maxf_normal_reg;
  reg [QUOTA_W-1:0] quota_express_reg;
  reg [QUOTA_W-1:0] quota_normal_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [ACT_W-1:0] default_action_reg;

  // RULE AND POLICER STAGING
  reg [KEY_W-1:0] rule_value_reg;
  reg [KEY_W-1:0] rule_mask_reg;
  reg [ACT_W-1:0] rule_action_reg;
  reg [RULE_W-1:0] rule_cmd_index_reg;
  reg rule_cmd_commit_reg;
  reg rule_wr_valid_reg;
  reg [DEPTH_W-1:0] pol_sigma_reg;
  reg [RATE_W-1:0] pol_rho_reg;
  reg [RATE_W-1:0] pol_peak_reg;
  reg [RULE_W-1:0] pol_cmd_index_reg;
  reg pol_cmd_write_reg;
  reg pol_wr_valid_reg;
  reg [31:0] pol_level_c_reg;
  reg [31:0] pol_level_p_reg;
  wire pol_rates_ok;

  // COMMANDS
  wire rule_cmd_go;
  wire pol_cmd_go;
  wire tbl_cmd_go;
  wire load_start;
  reg [1:0] load_stage_reg;  // staging load two cycles after the index moves
  reg load_policer_reg;
  wire load_busy;
  wire load_done;

  // TABLE WINDOW
  reg tbl_busy_reg;
  reg tbl_req_valid_reg;
  reg [TBL_W-1:0] tbl_table_reg;
  reg [SLOT_W-1:0] tbl_slot_reg;
  reg [TBL_DATA_W-1:0] tbl_data_reg;

  // INTERRUPTS
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear;
  reg init_done_prev_reg;
  reg irq_reg;
  wire policed_event;

  // EVENTS
  reg [`CRS_EV_N-1:0] ev_reg;

  // TICK
  reg [TIMER_W-1:0] tick_count_reg;
  reg [TIMER_W-1:0] tick_limit_reg;
  reg tick_reg;
  wire tick_due;

  // HANDSHAKES
  // Every ready is gated by rst_n so that no transfer is taken in the first cycle of a reset.
  assign s_axil_awready = rst_n && !aw_held_reg && !bvalid_reg && !load_busy;
  assign s_axil_wready = rst_n && !w_held_reg && !bvalid_reg && !load_busy;
  assign s_axil_arready = rst_n && !ar_held_reg && !rvalid_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  // WRITE ACCEPT
  // A write is applied in the cycle after both its address and data are held, and a read samples
  // in the cycle after its address is held. A read accepted in the same cycle as a write to the
  // same register therefore returns the old value. A load command holds its response until the
  // staging registers are filled, so a read issued after the response sees the loaded rule.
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
        bvalid_reg  <= !load_start;
        bresp_reg   <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (load_done) begin
        bvalid_reg <= 1'b1;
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
  assign write_any_byte = |w_strb_reg;
  assign pol_rates_ok = pol_peak_reg > pol_rho_reg;

  always @* begin
    case (write_addr)
      `CRS_REG_MODE, `CRS_REG_MAC_LO, `CRS_REG_MAC_HI, `CRS_REG_NET_ID, `CRS_REG_SUP_DA,
      `CRS_REG_TICK, `CRS_REG_NODE_FORGET, `CRS_REG_HIST_FORGET, `CRS_REG_PROXY_FORGET,
      `CRS_REG_REBOOT, `CRS_REG_SUP_INTERVAL, `CRS_REG_MAXF_EXP, `CRS_REG_MAXF_NORM,
      `CRS_REG_QUOTA_EXP, `CRS_REG_QUOTA_NORM, `CRS_REG_IRQ_STATUS, `CRS_REG_IRQ_ENABLE,
      REG_RULE_VALUE0, REG_RULE_VALUE1, REG_RULE_VALUE2, REG_RULE_VALUE3,
      REG_RULE_MASK0, REG_RULE_MASK1, REG_RULE_MASK2, REG_RULE_MASK3,
      `CRS_REG_RULE_ACTION, `CRS_REG_RULE_CMD, `CRS_REG_DEFAULT_ACTION,
      `CRS_REG_POL_SIGMA, `CRS_REG_POL_RHO, `CRS_REG_POL_PEAK:
      write_ok = 1'b1;
      `CRS_REG_POL_CMD:
      write_ok = !(write_any_byte && write_value[`CRS_POL_CMD_WRITE] && !pol_rates_ok);
      `CRS_REG_TBL_CMD: write_ok = !tbl_busy_reg;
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
  wire [31:0] view_rule_action = {{(32 - ACT_W) {1'b0}}, rule_action_reg};
  wire [31:0] view_default_action = {{(32 - ACT_W) {1'b0}}, default_action_reg};
  wire [31:0] view_rule_cmd = {
    23'd0, rule_cmd_commit_reg, {(`CRS_RULE_CMD_COMMIT - RULE_W) {1'b0}}, rule_cmd_index_reg
  };
  wire [31:0] view_pol_sigma = {{(32 - DEPTH_W) {1'b0}}, pol_sigma_reg};
  wire [31:0] view_pol_rho = {{(32 - RATE_W) {1'b0}}, pol_rho_reg};
  wire [31:0] view_pol_peak = {{(32 - RATE_W) {1'b0}}, pol_peak_reg};
  wire [31:0] view_pol_cmd = {
    23'd0, pol_cmd_write_reg, {(`CRS_POL_CMD_WRITE - RULE_W) {1'b0}}, pol_cmd_index_reg
  };
  wire [31:0] view_tbl_cmd = {
    tbl_busy_reg,
    {(`CRS_TBL_CMD_BUSY - SLOT_LSB - SLOT_W) {1'b0}},
    tbl_slot_reg,
    {(SLOT_LSB - TBL_W) {1'b0}},
    tbl_table_reg
  };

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
      REG_RULE_VALUE0: write_old = rule_value_reg[31:0];
      REG_RULE_VALUE1: write_old = rule_value_reg[63:32];
      REG_RULE_VALUE2: write_old = rule_value_reg[95:64];
      REG_RULE_VALUE3: write_old = rule_value_reg[127:96];
      REG_RULE_MASK0: write_old = rule_mask_reg[31:0];
      REG_RULE_MASK1: write_old = rule_mask_reg[63:32];
      REG_RULE_MASK2: write_old = rule_mask_reg[95:64];
      REG_RULE_MASK3: write_old = rule_mask_reg[127:96];
      `CRS_REG_RULE_ACTION: write_old = view_rule_action;
      `CRS_REG_RULE_CMD: write_old = view_rule_cmd;
      `CRS_REG_DEFAULT_ACTION: write_old = view_default_action;
      `CRS_REG_POL_SIGMA: write_old = view_pol_sigma;
      `CRS_REG_POL_RHO: write_old = view_pol_rho;
      `CRS_REG_POL_PEAK: write_old = view_pol_peak;
      `CRS_REG_POL_CMD: write_old = view_pol_cmd;
      `CRS_REG_TBL_CMD: write_old = view_tbl_cmd;
      default: write_old = 32'd0;
    endcase
  end

  assign write_value = (write_old & ~write_mask) | (w_data_reg & write_mask);

  // CONFIGURATION REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg           <= `CRS_RST_MODE;
      mac_reg            <= 48'd0;
      net_id_reg         <= 3'd0;
      sup_da_reg         <= `CRS_RST_SUP_DA;
      tick_period_reg    <= `CRS_RST_TICK;
      node_forget_reg    <= `CRS_RST_NODE_FORGET;
      hist_forget_reg    <= `CRS_RST_HIST_FORGET;
      proxy_forget_reg   <= `CRS_RST_PROXY_FORGET;
      reboot_reg         <= `CRS_RST_REBOOT;
      sup_interval_reg   <= `CRS_RST_SUP_INTERVAL;
      maxf_express_reg   <= `CRS_RST_MAXF;
      maxf_normal_reg    <= `CRS_RST_MAXF;
      quota_express_reg  <= `CRS_RST_QUOTA_EXP;
      quota_normal_reg   <= `CRS_RST_QUOTA_NORM;
      irq_enable_reg     <= {IRQ_W{1'b0}};
      default_action_reg <= `CRS_RST_DEFAULT_ACTION;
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
        `CRS_REG_DEFAULT_ACTION: default_action_reg <= write_value[ACT_W-1:0] & ACT_FIELDS;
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
  assign cfg_default_action = default_action_reg;

  // COMMAND DECODE
  // A command is taken from the register value after the byte merge. A write with no strobe
  // starts nothing, and a refused write starts nothing either.
  assign rule_cmd_go = write_go && write_any_byte && (write_addr == `CRS_REG_RULE_CMD);
  assign pol_cmd_go = write_go && write_any_byte && (write_addr == `CRS_REG_POL_CMD) && write_ok;
  assign tbl_cmd_go = write_go && write_any_byte && (write_addr == `CRS_REG_TBL_CMD) && write_ok;
  assign load_start = (rule_cmd_go && !write_value[`CRS_RULE_CMD_COMMIT]) ||
      (pol_cmd_go && !write_value[`CRS_POL_CMD_WRITE]);
  assign load_busy = |load_stage_reg;
  assign load_done = load_stage_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      load_stage_reg   <= 2'b00;
      load_policer_reg <= 1'b0;
    end else begin
      load_stage_reg <= {load_stage_reg[0], load_start};
      if (load_start) load_policer_reg <= pol_cmd_go;
    end
  end

  // RULE STAGING
  always @(posedge clk) begin
    if (!rst_n) begin
      rule_value_reg      <= {KEY_W{1'b0}};
      rule_mask_reg       <= {KEY_W{1'b0}};
      rule_action_reg     <= {ACT_W{1'b0}};
      rule_cmd_index_reg  <= {RULE_W{1'b0}};
      rule_cmd_commit_reg <= 1'b0;
      rule_wr_valid_reg   <= 1'b0;
    end else begin
      rule_wr_valid_reg <= rule_cmd_go && write_value[`CRS_RULE_CMD_COMMIT];
      if (load_done && !load_policer_reg) begin
        rule_value_reg  <= rule_rd_value;
        rule_mask_reg   <= rule_rd_mask;
        rule_action_reg <= rule_rd_action & ACT_FIELDS;
      end else if (write_go) begin
        case (write_addr)
          REG_RULE_VALUE0: rule_value_reg[31:0] <= write_value;
          REG_RULE_VALUE1: rule_value_reg[63:32] <= write_value;
          REG_RULE_VALUE2: rule_value_reg[95:64] <= write_value;
          REG_RULE_VALUE3: rule_value_reg[127:96] <= write_value;
          REG_RULE_MASK0: rule_mask_reg[31:0] <= write_value;
          REG_RULE_MASK1: rule_mask_reg[63:32] <= write_value;
          REG_RULE_MASK2: rule_mask_reg[95:64] <= write_value;
          REG_RULE_MASK3: rule_mask_reg[127:96] <= write_value;
          `CRS_REG_RULE_ACTION: rule_action_reg <= write_value[ACT_W-1:0] & ACT_FIELDS;
          `CRS_REG_RULE_CMD: begin
            rule_cmd_index_reg  <= write_value[RULE_W-1:0];
            rule_cmd_commit_reg <= write_value[`CRS_RULE_CMD_COMMIT];
          end
          default: ;
        endcase
      end
    end
  end

  assign rule_wr_valid  = rule_wr_valid_reg;
  assign rule_wr_index  = rule_cmd_index_reg;
  assign rule_wr_value  = rule_value_reg;
  assign rule_wr_mask   = rule_mask_reg;
  assign rule_wr_action = rule_action_reg;
  assign rule_rd_index  = rule_cmd_index_reg;

  // POLICER STAGING
  always @(posedge clk) begin
    if (!rst_n) begin
      pol_sigma_reg     <= {DEPTH_W{1'b0}};
      pol_rho_reg       <= {RATE_W{1'b0}};
      pol_peak_reg      <= {RATE_W{1'b0}};
      pol_cmd_index_reg <= {RULE_W{1'b0}};
      pol_cmd_write_reg <= 1'b0;
      pol_wr_valid_reg  <= 1'b0;
      pol_level_c_reg   <= 32'd0;
      pol_level_p_reg   <= 32'd0;
    end else begin
      pol_wr_valid_reg <= pol_cmd_go && write_value[`CRS_POL_CMD_WRITE];
      if (load_done && load_policer_reg) begin
        pol_sigma_reg   <= pol_rd_sigma;
        pol_rho_reg     <= pol_rd_rho;
        pol_peak_reg    <= pol_rd_peak;
        pol_level_c_reg <= pol_rd_level_c;
        pol_level_p_reg <= pol_rd_level_p;
      end else if (write_go && write_ok) begin
        case (write_addr)
          `CRS_REG_POL_SIGMA: pol_sigma_reg <= write_value[DEPTH_W-1:0];
          `CRS_REG_POL_RHO: pol_rho_reg <= write_value[RATE_W-1:0];
          `CRS_REG_POL_PEAK: pol_peak_reg <= write_value[RATE_W-1:0];
          `CRS_REG_POL_CMD: begin
            pol_cmd_index_reg <= write_value[RULE_W-1:0];
            pol_cmd_write_reg <= write_value[`CRS_POL_CMD_WRITE];
          end
          default: ;
        endcase
      end
    end
  end

  assign pol_wr_valid = pol_wr_valid_reg;
  assign pol_wr_index = pol_cmd_index_reg;
  assign pol_wr_sigma = pol_sigma_reg;
  assign pol_wr_rho   = pol_rho_reg;
  assign pol_wr_peak  = pol_peak_reg;
  assign pol_rd_index = pol_cmd_index_reg;

  // TABLE WINDOW
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_busy_reg      <= 1'b0;
      tbl_req_valid_reg <= 1'b0;
      tbl_table_reg     <= {TBL_W{1'b0}};
      tbl_slot_reg      <= {SLOT_W{1'b0}};
      tbl_data_reg      <= {TBL_DATA_W{1'b0}};
    end else if (tbl_cmd_go) begin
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

  assign tbl_req_valid = tbl_req_valid_reg;
  assign tbl_req_table = tbl_table_reg;
  assign tbl_req_slot  = tbl_slot_reg;

  // EVENT COUNTERS
  // Events are registered before the counters and the interrupt status, which keeps the counter
  // logic off the event logic of the other units.
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_reg <= {`CRS_EV_N{1'b0}};
    end else begin
      ev_reg <= ev;
    end
  end

  // RULE COUNTERS
  assign rule_counter_word = ar_word_reg - RULE_COUNTER_BASE_WORD;
  assign rule_counter_hit = (rule_counter_word < RULE_COUNTER_WORDS) &&
      (rule_counter_word[1:0] != RULE_COUNTER_UNUSED_WORD);

  // COUNTER RAM
  // A counter read waits for its own op in the counter engine, one or two cycles longer than
  // other reads.
  assign event_counter_hit = counter_hit && counter_used(counter_index);
  assign counter_read = ar_held_reg && (event_counter_hit || rule_counter_hit);
  assign counter_address = counter_hit ? {1'b0, counter_index} :
      {1'b1, rule_counter_word[CNT_ADDR_W-2:0]};

  crs_csr_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_pulse  (ev_reg),
      .hit_valid    (rule_hit_valid),
      .hit_index    (rule_hit_index),
      .hit_policed  (rule_hit_policed),
      .bytes_valid  (rule_bytes_valid),
      .bytes_index  (rule_bytes_index),
      .bytes_len    (rule_bytes_len),
      .read_valid   (counter_read),
      .read_address (counter_address),
      .read_done    (counter_read_done),
      .read_value   (counter_read_value),
      .policed_event(policed_event)
  );

  // INTERRUPTS
  integer port;

  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`CRS_IRQ_TWIN_LOSS] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_TWIN_LOSS];
    irq_set[`CRS_IRQ_STASH_OVF] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_STASH_OVF];
    irq_set[`CRS_IRQ_NODE_REFUSED] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_NODE_REFUSED];
    irq_set[`CRS_IRQ_PROXY_REFUSED] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_PROXY_REFUSED];
    irq_set[`CRS_IRQ_BEHIND] = ev_reg[`CRS_EV_GLOBAL_BASE+`CRS_EV_BEHIND];
    irq_set[`CRS_IRQ_POLICER_DROP] = policed_event;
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
      irq_set[`CRS_IRQ_SA_DROP] = irq_set[`CRS_IRQ_SA_DROP] | ev_reg[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_SA_DROP];
      irq_set[`CRS_IRQ_PRED_MISMATCH] = irq_set[`CRS_IRQ_PRED_MISMATCH] | ev_reg[
      `CRS_EV_OUT_BASE(port)
      +`CRS_EV_PRED_MISMATCH];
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
      if (counter_read) begin
        if (counter_read_done) begin
          ar_held_reg <= 1'b0;
          rvalid_reg  <= 1'b1;
          rdata_reg   <= counter_read_value;
          rresp_reg   <= RESP_OKAY;
        end
      end else if (ar_held_reg) begin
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
  assign tbl_data_word = ar_word_reg - TBL_DATA_BASE_WORD;
  assign tbl_data_index = tbl_data_word[TBL_DATA_INDEX_W-1:0];
  assign tbl_data_hit = tbl_data_word < `CRS_TBL_WORDS;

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
      REG_RULE_VALUE0: read_data = rule_value_reg[31:0];
      REG_RULE_VALUE1: read_data = rule_value_reg[63:32];
      REG_RULE_VALUE2: read_data = rule_value_reg[95:64];
      REG_RULE_VALUE3: read_data = rule_value_reg[127:96];
      REG_RULE_MASK0: read_data = rule_mask_reg[31:0];
      REG_RULE_MASK1: read_data = rule_mask_reg[63:32];
      REG_RULE_MASK2: read_data = rule_mask_reg[95:64];
      REG_RULE_MASK3: read_data = rule_mask_reg[127:96];
      `CRS_REG_RULE_ACTION: read_data = view_rule_action;
      `CRS_REG_RULE_CMD: read_data = view_rule_cmd;
      `CRS_REG_DEFAULT_ACTION: read_data = view_default_action;
      `CRS_REG_POL_SIGMA: read_data = view_pol_sigma;
      `CRS_REG_POL_RHO: read_data = view_pol_rho;
      `CRS_REG_POL_PEAK: read_data = view_pol_peak;
      `CRS_REG_POL_CMD: read_data = view_pol_cmd;
      `CRS_REG_POL_LEVEL_C: read_data = pol_level_c_reg;
      `CRS_REG_POL_LEVEL_P: read_data = pol_level_p_reg;
      `CRS_REG_TBL_CMD: read_data = view_tbl_cmd;
      default: begin
        if (tbl_data_hit) begin
          read_data = tbl_data_reg[tbl_data_index*32+:32];
        end else if (counter_hit || rule_counter_hit) begin
          read_data = 32'd0;  // unused index, the others answer from the counter RAM
        end else begin
          read_data = 32'd0;
          read_ok   = 1'b0;
        end
      end
    endcase
  end

endmodule
