// Assertions bound into crs_csr.
`include "crs_defs.vh"

module crs_csr_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`CRS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [                 2:0] s_axil_awprot,
    input logic                        s_axil_awvalid,
    input logic                        s_axil_awready,
    input logic [                31:0] s_axil_wdata,
    input logic [                 3:0] s_axil_wstrb,
    input logic                        s_axil_wvalid,
    input logic                        s_axil_wready,
    input logic [                 1:0] s_axil_bresp,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic [`CRS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [                 2:0] s_axil_arprot,
    input logic                        s_axil_arvalid,
    input logic                        s_axil_arready,
    input logic [                31:0] s_axil_rdata,
    input logic [                 1:0] s_axil_rresp,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic                        tick,
    input logic                        irq,
    input logic [                31:0] tick_count_reg,
    input logic [                31:0] tick_limit_reg,
    input logic [      `CRS_IRQ_W-1:0] irq_status_reg,
    input logic [      `CRS_IRQ_W-1:0] irq_enable_reg,
    input logic [      `CRS_IRQ_W-1:0] irq_set,
    input logic                        init_done,
    input logic                        write_go,
    input logic [`CRS_AXIL_ADDR_W-1:0] write_addr,
    input logic [                 1:0] load_stage_reg,
    input logic                        rule_wr_valid,
    input logic [     `CRS_RULE_W-1:0] rule_rd_index,
    input logic                        pol_wr_valid,
    input logic [ `CRS_POL_RATE_W-1:0] pol_wr_rho,
    input logic [ `CRS_POL_RATE_W-1:0] pol_wr_peak,
    input logic [     `CRS_RULE_W-1:0] pol_rd_index,
    input logic                        tbl_busy_reg,
    input logic                        tbl_req_valid,
    input logic                        tbl_req_ready,
    input logic [      `CRS_TBL_W-1:0] tbl_req_table,
    input logic [ `CRS_TBL_SLOT_W-1:0] tbl_req_slot,
    input logic                        tbl_rsp_valid
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int TABLE_BUSY_LIMIT = 200;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OUTSTANDING TRANSFERS
  logic aw_open_q;
  logic w_open_q;
  logic ar_open_q;
  logic after_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_open_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_open_q <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_open_q <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        ar_open_q <= 1'b0;
      end
    end
    after_reset_q <= !rst_n;
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_no_response_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) after_reset_q && rst_n |->
                   !s_axil_bvalid && !s_axil_rvalid);

  a_ready_first_cycle :
  assert property (@(posedge clk) disable iff (1'b0) after_reset_q && rst_n |->
                   s_axil_awready && s_axil_wready && s_axil_arready);

  // MASTER RULES
  a_aw_holds :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      {s_axil_awaddr, s_axil_awprot}
  ));

  a_w_holds :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_ar_holds :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      {s_axil_araddr, s_axil_arprot}
  ));

  // SLAVE RULES
  a_b_holds :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_holds :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  a_b_after_aw_and_w :
  assert property (s_axil_bvalid |-> aw_open_q && w_open_q);

  a_r_after_ar :
  assert property (s_axil_rvalid |-> ar_open_q);

  a_one_write :
  assert property (aw_open_q |-> !s_axil_awready);

  a_one_write_data :
  assert property (w_open_q |-> !s_axil_wready);

  a_one_read :
  assert property (ar_open_q |-> !s_axil_arready);

  a_b_resp_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp != RESP_EXOKAY && s_axil_bresp != RESP_DECERR);

  a_r_resp_legal :
  assert property (s_axil_rvalid |-> s_axil_rresp != RESP_EXOKAY && s_axil_rresp != RESP_DECERR);

  // INTERRUPTS
  a_irq_registered :
  assert property (##1 irq == $past(|(irq_status_reg & irq_enable_reg)));

  a_set_wins :
  assert property (|irq_set |=> (irq_status_reg & $past(irq_set)) == $past(irq_set));

  // RULE AND POLICER COMMANDS
  a_rule_commit_pulse :
  assert property (rule_wr_valid |=> !rule_wr_valid);

  a_policer_write_pulse :
  assert property (pol_wr_valid |=> !pol_wr_valid);

  a_policer_rates :
  assert property (pol_wr_valid |-> pol_wr_peak > pol_wr_rho);

  a_load_holds_writes :
  assert property (|load_stage_reg |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid);

  a_load_index_held :
  assert property (load_stage_reg[1] |-> $stable(rule_rd_index) && $stable(pol_rd_index));

  a_load_response :
  assert property (load_stage_reg[1] |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY);

  // TABLE WINDOW
  int busy_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !tbl_busy_reg) busy_cycles_q <= 0;
    else if (init_done) busy_cycles_q <= busy_cycles_q + 1;
  end

  a_tbl_req_holds :
  assert property (tbl_req_valid && !tbl_req_ready |=> tbl_req_valid && $stable(
      {tbl_req_table, tbl_req_slot}
  ));

  a_tbl_req_while_busy :
  assert property (tbl_req_valid |-> tbl_busy_reg);

  a_tbl_ready_with_request :
  assert property (tbl_req_ready |-> tbl_req_valid);

  a_tbl_response_after_accept :
  assert property (tbl_rsp_valid |-> tbl_busy_reg && (!tbl_req_valid || tbl_req_ready));

  a_tbl_busy_until_response :
  assert property (tbl_busy_reg && !tbl_rsp_valid |=> tbl_busy_reg);

  a_tbl_busy_bound :
  assert property (busy_cycles_q <= TABLE_BUSY_LIMIT);

  a_tbl_write_while_busy :
  assert property (write_go && write_addr == `CRS_REG_TBL_CMD && tbl_busy_reg |=>
                   s_axil_bvalid && s_axil_bresp == RESP_SLVERR && tbl_busy_reg);

  // TICK
  a_tick_count_bound :
  assert property (##1 tick_count_reg <= $past(tick_limit_reg));

  a_tick_every_cycle :
  assert property (tick_limit_reg == 32'd0 |=> tick);

  // REQUESTS THAT MEET
  c_irq_event_with_clear :
  cover property (write_go && write_addr == `CRS_REG_IRQ_STATUS && |irq_set);

  c_staging_read_during_load :
  cover property (s_axil_arvalid && s_axil_arready && |load_stage_reg);

  c_table_write_while_busy :
  cover property (write_go && write_addr == `CRS_REG_TBL_CMD && tbl_busy_reg);

endmodule

bind crs_csr crs_csr_checker u_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .tick          (tick),
    .irq           (irq),
    .tick_count_reg(u_regs.tick_count_reg),
    .tick_limit_reg(u_regs.tick_limit_reg),
    .irq_status_reg(u_regs.irq_status_reg),
    .irq_enable_reg(u_regs.irq_enable_reg),
    .irq_set       (u_regs.irq_set),
    .init_done     (init_done),
    .write_go      (write_go),
    .write_addr    (write_addr),
    .load_stage_reg(u_staging.load_stage_reg),
    .rule_wr_valid (rule_wr_valid),
    .rule_rd_index (rule_rd_index),
    .pol_wr_valid  (pol_wr_valid),
    .pol_wr_rho    (pol_wr_rho),
    .pol_wr_peak   (pol_wr_peak),
    .pol_rd_index  (pol_rd_index),
    .tbl_busy_reg  (u_table.tbl_busy_reg),
    .tbl_req_valid (tbl_req_valid),
    .tbl_req_ready (tbl_req_ready),
    .tbl_req_table (tbl_req_table),
    .tbl_req_slot  (tbl_req_slot),
    .tbl_rsp_valid (tbl_rsp_valid)
);
