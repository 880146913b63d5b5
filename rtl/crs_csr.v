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

  // REGISTER WIDTHS
  localparam STAMP_W = `CRS_STAMP_W;
  localparam LEN_W = `CRS_LEN_W;
  localparam QUOTA_W = `CRS_QUOTA_W;
  localparam IRQ_W = `CRS_IRQ_W;
  localparam TIMER_W = `CRS_TIMER_W;
  localparam ACT_W = `CRS_ACT_W;
  localparam RULE_W = `CRS_RULE_W;
  localparam DEPTH_W = `CRS_POL_DEPTH_W;
  localparam RATE_W = `CRS_POL_RATE_W;
  localparam TBL_W = `CRS_TBL_W;
  localparam SLOT_W = `CRS_TBL_SLOT_W;
  localparam TBL_DATA_W = `CRS_TBL_DATA_W;
  localparam STASH_W = `CRS_STASH_FILL_W;
  localparam SLOT_LSB = 16;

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

  // AXI4-LITE CHANNELS
  wire              write_go;
  wire [ADDR_W-1:0] write_addr;
  wire [      31:0] write_data;
  wire [       3:0] write_strb;
  reg               write_ok;
  wire              read_held;
  wire [ADDR_W-1:0] read_addr;
  reg  [      31:0] read_data;
  reg               read_ok;
  wire              counter_read;
  wire              counter_read_done;
  wire [      31:0] counter_read_value;
  wire              load_start;
  wire              load_busy;
  wire              load_done;
  wire              tbl_busy;

  crs_csr_axil u_axil (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .write_go        (write_go),
      .write_addr      (write_addr),
      .write_data      (write_data),
      .write_strb      (write_strb),
      .write_ok        (write_ok),
      .response_hold   (load_start),
      .response_release(load_done),
      .write_stall     (load_busy),
      .read_held       (read_held),
      .read_addr       (read_addr),
      .read_ready      (!counter_read || counter_read_done),
      .read_data       (counter_read ? counter_read_value : read_data),
      .read_ok         (counter_read || read_ok)
  );

  // WRITE DECODE
  wire [31:0] write_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };
  wire write_any_byte = |write_strb;
  wire pol_rates_ok = pol_wr_peak > pol_wr_rho;
  reg [31:0] write_old;
  wire [31:0] write_value;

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
      `CRS_REG_TBL_CMD: write_ok = !tbl_busy;
      default: write_ok = 1'b0;
    endcase
  end

  // REGISTER FILE
  wire [          1:0] mode;
  wire [  TIMER_W-1:0] tick_period;
  wire [  STASH_W-1:0] stash_fill;
  wire [  STASH_W-1:0] stash_high;
  wire [    IRQ_W-1:0] irq_status;
  wire [    IRQ_W-1:0] irq_enable;
  reg  [`CRS_EV_N-1:0] ev_reg;
  wire                 policed_event;

  crs_csr_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_go       (write_go),
      .write_addr     (write_addr),
      .write_value    (write_value),
      .write_ones     (write_data[IRQ_W-1:0] & write_mask[IRQ_W-1:0]),
      .init_done      (init_done),
      .hist_stash_fill(hist_stash_fill),
      .event_pulse    (ev_reg),
      .policed_event  (policed_event),
      .mode           (mode),
      .own_mac        (cfg_own_mac),
      .net_id         (cfg_net_id),
      .sup_da         (cfg_sup_da),
      .tick_period    (tick_period),
      .node_forget    (cfg_node_forget),
      .hist_forget    (cfg_hist_forget),
      .proxy_forget   (cfg_proxy_forget),
      .reboot         (cfg_reboot),
      .sup_interval   (cfg_sup_interval),
      .maxf_express   (cfg_maxf_express),
      .maxf_normal    (cfg_maxf_normal),
      .quota_express  (cfg_quota_express),
      .quota_normal   (cfg_quota_normal),
      .default_action (cfg_default_action),
      .stash_fill     (stash_fill),
      .stash_high     (stash_high),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .tick           (tick),
      .irq            (irq)
  );

  assign cfg_ring_on   = mode[0];
  assign cfg_redbox_on = mode[1];

  // RULE AND POLICER STAGING
  wire        rule_commit;
  wire        pol_write;
  wire [31:0] pol_level_c;
  wire [31:0] pol_level_p;

  crs_csr_staging u_staging (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_go      (write_go),
      .write_ok      (write_ok),
      .write_any_byte(write_any_byte),
      .write_addr    (write_addr),
      .write_value   (write_value),
      .load_start    (load_start),
      .load_busy     (load_busy),
      .load_done     (load_done),
      .rule_wr_valid (rule_wr_valid),
      .rule_wr_index (rule_wr_index),
      .rule_wr_value (rule_wr_value),
      .rule_wr_mask  (rule_wr_mask),
      .rule_wr_action(rule_wr_action),
      .rule_commit   (rule_commit),
      .rule_rd_index (rule_rd_index),
      .rule_rd_value (rule_rd_value),
      .rule_rd_mask  (rule_rd_mask),
      .rule_rd_action(rule_rd_action),
      .pol_wr_valid  (pol_wr_valid),
      .pol_wr_index  (pol_wr_index),
      .pol_wr_sigma  (pol_wr_sigma),
      .pol_wr_rho    (pol_wr_rho),
      .pol_wr_peak   (pol_wr_peak),
      .pol_write     (pol_write),
      .pol_level_c   (pol_level_c),
      .pol_level_p   (pol_level_p),
      .pol_rd_index  (pol_rd_index),
      .pol_rd_sigma  (pol_rd_sigma),
      .pol_rd_rho    (pol_rd_rho),
      .pol_rd_peak   (pol_rd_peak),
      .pol_rd_level_c(pol_rd_level_c),
      .pol_rd_level_p(pol_rd_level_p)
  );

  // TABLE WINDOW
  wire [TBL_DATA_W-1:0] tbl_data;

  crs_csr_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .command      (write_go && write_any_byte && (write_addr == `CRS_REG_TBL_CMD) && write_ok),
      .write_value  (write_value),
      .busy         (tbl_busy),
      .data         (tbl_data),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req_table(tbl_req_table),
      .tbl_req_slot (tbl_req_slot),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data (tbl_rsp_data)
  );

  // REGISTER VIEWS
  wire [31:0] view_status = {30'd0, reboot_active, init_done};
  wire [31:0] view_hist_stash = {20'd0, stash_high, 4'd0, stash_fill};
  wire [31:0] view_mode = {30'd0, mode};
  wire [31:0] view_mac_lo = cfg_own_mac[31:0];
  wire [31:0] view_mac_hi = {16'd0, cfg_own_mac[47:32]};
  wire [31:0] view_net_id = {29'd0, cfg_net_id};
  wire [31:0] view_sup_da = {24'd0, cfg_sup_da};
  wire [31:0] view_node_forget = {{(32 - STAMP_W) {1'b0}}, cfg_node_forget};
  wire [31:0] view_hist_forget = {{(32 - STAMP_W) {1'b0}}, cfg_hist_forget};
  wire [31:0] view_proxy_forget = {{(32 - STAMP_W) {1'b0}}, cfg_proxy_forget};
  wire [31:0] view_reboot = {{(32 - STAMP_W) {1'b0}}, cfg_reboot};
  wire [31:0] view_sup_interval = {{(32 - STAMP_W) {1'b0}}, cfg_sup_interval};
  wire [31:0] view_maxf_express = {{(32 - LEN_W) {1'b0}}, cfg_maxf_express};
  wire [31:0] view_maxf_normal = {{(32 - LEN_W) {1'b0}}, cfg_maxf_normal};
  wire [31:0] view_quota_express = {{(32 - QUOTA_W) {1'b0}}, cfg_quota_express};
  wire [31:0] view_quota_normal = {{(32 - QUOTA_W) {1'b0}}, cfg_quota_normal};
  wire [31:0] view_irq_status = {{(32 - IRQ_W) {1'b0}}, irq_status};
  wire [31:0] view_irq_enable = {{(32 - IRQ_W) {1'b0}}, irq_enable};
  wire [31:0] view_rule_action = {{(32 - ACT_W) {1'b0}}, rule_wr_action};
  wire [31:0] view_default_action = {{(32 - ACT_W) {1'b0}}, cfg_default_action};
  wire [31:0] view_rule_cmd = {
    23'd0, rule_commit, {(`CRS_RULE_CMD_COMMIT - RULE_W) {1'b0}}, rule_wr_index
  };
  wire [31:0] view_pol_sigma = {{(32 - DEPTH_W) {1'b0}}, pol_wr_sigma};
  wire [31:0] view_pol_rho = {{(32 - RATE_W) {1'b0}}, pol_wr_rho};
  wire [31:0] view_pol_peak = {{(32 - RATE_W) {1'b0}}, pol_wr_peak};
  wire [31:0] view_pol_cmd = {
    23'd0, pol_write, {(`CRS_POL_CMD_WRITE - RULE_W) {1'b0}}, pol_wr_index
  };
  wire [31:0] view_tbl_cmd = {
    tbl_busy,
    {(`CRS_TBL_CMD_BUSY - SLOT_LSB - SLOT_W) {1'b0}},
    tbl_req_slot,
    {(SLOT_LSB - TBL_W) {1'b0}},
    tbl_req_table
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
      `CRS_REG_TICK: write_old = tick_period;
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
      REG_RULE_VALUE0: write_old = rule_wr_value[31:0];
      REG_RULE_VALUE1: write_old = rule_wr_value[63:32];
      REG_RULE_VALUE2: write_old = rule_wr_value[95:64];
      REG_RULE_VALUE3: write_old = rule_wr_value[127:96];
      REG_RULE_MASK0: write_old = rule_wr_mask[31:0];
      REG_RULE_MASK1: write_old = rule_wr_mask[63:32];
      REG_RULE_MASK2: write_old = rule_wr_mask[95:64];
      REG_RULE_MASK3: write_old = rule_wr_mask[127:96];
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

  assign write_value = (write_old & ~write_mask) | (write_data & write_mask);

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

  // COUNTER RAM
  // A counter read waits for its own op in the counter engine, one or two cycles longer than
  // other reads.
  wire [WORD_W-1:0] read_word = read_addr[ADDR_W-1:2];
  wire [WORD_W-1:0] counter_word = read_word - COUNTER_BASE_WORD;
  wire [COUNTER_INDEX_W-1:0] counter_index = counter_word[COUNTER_INDEX_W-1:0];
  wire counter_hit = counter_word < `CRS_EV_N;
  wire event_counter_hit = counter_hit && counter_used(counter_index);
  wire [WORD_W-1:0] rule_counter_word = read_word - RULE_COUNTER_BASE_WORD;
  wire rule_counter_hit = (rule_counter_word < RULE_COUNTER_WORDS) &&
      (rule_counter_word[1:0] != RULE_COUNTER_UNUSED_WORD);
  wire [CNT_ADDR_W-1:0] counter_address = counter_hit ? {1'b0, counter_index} :
      {1'b1, rule_counter_word[CNT_ADDR_W-2:0]};

  assign counter_read = read_held && (event_counter_hit || rule_counter_hit);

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

  // READ DECODE
  wire [WORD_W-1:0] tbl_data_word = read_word - TBL_DATA_BASE_WORD;
  wire [TBL_DATA_INDEX_W-1:0] tbl_data_index = tbl_data_word[TBL_DATA_INDEX_W-1:0];
  wire tbl_data_hit = tbl_data_word < `CRS_TBL_WORDS;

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
      `CRS_REG_TICK: read_data = tick_period;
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
      REG_RULE_VALUE0: read_data = rule_wr_value[31:0];
      REG_RULE_VALUE1: read_data = rule_wr_value[63:32];
      REG_RULE_VALUE2: read_data = rule_wr_value[95:64];
      REG_RULE_VALUE3: read_data = rule_wr_value[127:96];
      REG_RULE_MASK0: read_data = rule_wr_mask[31:0];
      REG_RULE_MASK1: read_data = rule_wr_mask[63:32];
      REG_RULE_MASK2: read_data = rule_wr_mask[95:64];
      REG_RULE_MASK3: read_data = rule_wr_mask[127:96];
      `CRS_REG_RULE_ACTION: read_data = view_rule_action;
      `CRS_REG_RULE_CMD: read_data = view_rule_cmd;
      `CRS_REG_DEFAULT_ACTION: read_data = view_default_action;
      `CRS_REG_POL_SIGMA: read_data = view_pol_sigma;
      `CRS_REG_POL_RHO: read_data = view_pol_rho;
      `CRS_REG_POL_PEAK: read_data = view_pol_peak;
      `CRS_REG_POL_CMD: read_data = view_pol_cmd;
      `CRS_REG_POL_LEVEL_C: read_data = pol_level_c;
      `CRS_REG_POL_LEVEL_P: read_data = pol_level_p;
      `CRS_REG_TBL_CMD: read_data = view_tbl_cmd;
      default: begin
        if (tbl_data_hit) begin
          read_data = tbl_data[tbl_data_index*32+:32];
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
