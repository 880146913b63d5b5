// Configuration registers, tick, stash fill and interrupts of the register slave.
`include "crs_defs.vh"

module crs_csr_regs (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         write_go,
    input  wire [ `CRS_AXIL_ADDR_W-1:0] write_addr,
    input  wire [                 31:0] write_value,      // merged with the old value
    input  wire [       `CRS_IRQ_W-1:0] write_ones,       // data bits under a strobe
    input  wire                         init_done,
    input  wire [`CRS_STASH_FILL_W-1:0] hist_stash_fill,
    // Only the events that raise an interrupt are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `CRS_EV_N-1:0] event_pulse,      // registered events
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         policed_event,
    output wire [                  1:0] mode,
    output wire [                 47:0] own_mac,
    output wire [                  2:0] net_id,
    output wire [                  7:0] sup_da,
    output wire [     `CRS_TIMER_W-1:0] tick_period,
    output wire [     `CRS_STAMP_W-1:0] node_forget,
    output wire [     `CRS_STAMP_W-1:0] hist_forget,
    output wire [     `CRS_STAMP_W-1:0] proxy_forget,
    output wire [     `CRS_STAMP_W-1:0] reboot,
    output wire [     `CRS_STAMP_W-1:0] sup_interval,
    output wire [       `CRS_LEN_W-1:0] maxf_express,
    output wire [       `CRS_LEN_W-1:0] maxf_normal,
    output wire [     `CRS_QUOTA_W-1:0] quota_express,
    output wire [     `CRS_QUOTA_W-1:0] quota_normal,
    output wire [       `CRS_ACT_W-1:0] default_action,
    output wire [`CRS_STASH_FILL_W-1:0] stash_fill,
    output wire [`CRS_STASH_FILL_W-1:0] stash_high,
    output wire [       `CRS_IRQ_W-1:0] irq_status,
    output wire [       `CRS_IRQ_W-1:0] irq_enable,
    output wire                         tick,
    output wire                         irq
);

  localparam STAMP_W = `CRS_STAMP_W;
  localparam LEN_W = `CRS_LEN_W;
  localparam QUOTA_W = `CRS_QUOTA_W;
  localparam IRQ_W = `CRS_IRQ_W;
  localparam TIMER_W = `CRS_TIMER_W;
  localparam ACT_W = `CRS_ACT_W;
  localparam STASH_W = `CRS_STASH_FILL_W;
  localparam [TIMER_W-1:0] RESET_TICK_LIMIT = `CRS_RST_TICK - 1;
  localparam [ACT_W-1:0] ACT_FIELDS = 13'h1FF1;  // bits 3:1 unused

  // CONFIGURATION REGISTERS
  reg [        1:0] mode_reg;
  reg [       47:0] mac_reg;
  reg [        2:0] net_id_reg;
  reg [        7:0] sup_da_reg;
  reg [TIMER_W-1:0] tick_period_reg;
  reg [STAMP_W-1:0] node_forget_reg;
  reg [STAMP_W-1:0] hist_forget_reg;
  reg [STAMP_W-1:0] proxy_forget_reg;
  reg [STAMP_W-1:0] reboot_reg;
  reg [STAMP_W-1:0] sup_interval_reg;
  reg [  LEN_W-1:0] maxf_express_reg;
  reg [  LEN_W-1:0] maxf_normal_reg;
  reg [QUOTA_W-1:0] quota_express_reg;
  reg [QUOTA_W-1:0] quota_normal_reg;
  reg [  IRQ_W-1:0] irq_enable_reg;
  reg [  ACT_W-1:0] default_action_reg;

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

  assign mode           = mode_reg;
  assign own_mac        = mac_reg;
  assign net_id         = net_id_reg;
  assign sup_da         = sup_da_reg;
  assign tick_period    = tick_period_reg;
  assign node_forget    = node_forget_reg;
  assign hist_forget    = hist_forget_reg;
  assign proxy_forget   = proxy_forget_reg;
  assign reboot         = reboot_reg;
  assign sup_interval   = sup_interval_reg;
  assign maxf_express   = maxf_express_reg;
  assign maxf_normal    = maxf_normal_reg;
  assign quota_express  = quota_express_reg;
  assign quota_normal   = quota_normal_reg;
  assign irq_enable     = irq_enable_reg;
  assign default_action = default_action_reg;

  // HISTORY STASH FILL
  reg [STASH_W-1:0] stash_fill_reg;
  reg [STASH_W-1:0] stash_high_reg;  // high-water mark since reset

  always @(posedge clk) begin
    if (!rst_n) begin
      stash_fill_reg <= {STASH_W{1'b0}};
      stash_high_reg <= {STASH_W{1'b0}};
    end else begin
      stash_fill_reg <= hist_stash_fill;
      if (stash_fill_reg > stash_high_reg) stash_high_reg <= stash_fill_reg;
    end
  end

  assign stash_fill = stash_fill_reg;
  assign stash_high = stash_high_reg;

  // INTERRUPTS
  reg     [IRQ_W-1:0] irq_status_reg;
  reg     [IRQ_W-1:0] irq_set;
  wire    [IRQ_W-1:0] irq_clear;
  reg                 init_done_prev_reg;
  reg                 irq_reg;
  integer             port;

  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`CRS_IRQ_TWIN_LOSS] = event_pulse[`CRS_EV_GLOBAL_BASE+`CRS_EV_TWIN_LOSS];
    irq_set[`CRS_IRQ_STASH_OVF] = event_pulse[`CRS_EV_GLOBAL_BASE+`CRS_EV_STASH_OVF];
    irq_set[`CRS_IRQ_NODE_REFUSED] = event_pulse[`CRS_EV_GLOBAL_BASE+`CRS_EV_NODE_REFUSED];
    irq_set[`CRS_IRQ_PROXY_REFUSED] = event_pulse[`CRS_EV_GLOBAL_BASE+`CRS_EV_PROXY_REFUSED];
    irq_set[`CRS_IRQ_BEHIND] = event_pulse[`CRS_EV_GLOBAL_BASE+`CRS_EV_BEHIND];
    irq_set[`CRS_IRQ_POLICER_DROP] = policed_event;
    for (port = 0; port < `CRS_NPORTS; port = port + 1) begin
      irq_set[`CRS_IRQ_QUEUE_DROP] = irq_set[`CRS_IRQ_QUEUE_DROP] | event_pulse[
      `CRS_EV_OUT_BASE(port)
      +`CRS_EV_DROP_EXPRESS] | event_pulse[
      `CRS_EV_OUT_BASE(port)
      +`CRS_EV_DROP_NORMAL];
      irq_set[`CRS_IRQ_RX_ERROR] = irq_set[`CRS_IRQ_RX_ERROR] | event_pulse[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_RX_BAD_FCS] | event_pulse[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_RX_SIZE_ERR] | event_pulse[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_RX_TRUNC];
      irq_set[`CRS_IRQ_SA_DROP] = irq_set[`CRS_IRQ_SA_DROP] | event_pulse[
      `CRS_EV_IN_BASE(port)
      +`CRS_EV_SA_DROP];
      irq_set[`CRS_IRQ_PRED_MISMATCH] = irq_set[`CRS_IRQ_PRED_MISMATCH] | event_pulse[
      `CRS_EV_OUT_BASE(port)
      +`CRS_EV_PRED_MISMATCH];
    end
    irq_set[`CRS_IRQ_INIT_DONE] = init_done && !init_done_prev_reg;
  end

  assign irq_clear = (write_go && (write_addr == `CRS_REG_IRQ_STATUS)) ? write_ones : {IRQ_W{1'b0}};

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

  assign irq_status = irq_status_reg;
  assign irq = irq_reg;

  // TICK
  // The count is compared with the limit by greater-or-equal, so a period written below the
  // current count gives a tick at once instead of waiting for the count to wrap.
  reg  [TIMER_W-1:0] tick_count_reg;
  reg  [TIMER_W-1:0] tick_limit_reg;
  reg                tick_reg;
  wire               tick_due = tick_count_reg >= tick_limit_reg;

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

endmodule
