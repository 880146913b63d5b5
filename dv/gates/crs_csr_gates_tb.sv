// Register block netlist against the RTL register block, from X and under random accesses.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_csr_gates_tb;

  localparam TEST_NAME = "gates_csr";
  localparam integer ACCESSES = 2500;
  localparam integer RESET_CYCLES = 8;
  localparam integer INIT_CYCLES = 300;
  localparam integer WATCHDOG = 400000;
  localparam integer ADDR_W = `CRS_AXIL_ADDR_W;
  localparam integer CFG_W = 48 + 1 + 1 + 3 + 8 + 5 * `CRS_STAMP_W + 2 * `CRS_LEN_W +
      2 * `CRS_QUOTA_W + `CRS_ACT_W;
  localparam integer RULE_OUT_W = 1 + 2 * `CRS_RULE_W + 2 * `CRS_KEY_W + `CRS_ACT_W;
  localparam integer POL_OUT_W = 1 + 2 * `CRS_RULE_W + `CRS_POL_DEPTH_W + 2 * `CRS_POL_RATE_W;
  localparam integer OUT_W = 41 + CFG_W + RULE_OUT_W + POL_OUT_W + 1 + `CRS_TBL_W +
      `CRS_TBL_SLOT_W + 2;

  `include "crs_gates_common.svh"

  // AXI4-LITE
  reg     [           ADDR_W-1:0] awaddr = {ADDR_W{1'b0}};
  reg                             awvalid = 1'b0;
  reg     [                 31:0] wdata = 32'd0;
  reg     [                  3:0] wstrb = 4'hF;
  reg                             wvalid = 1'b0;
  reg                             bready = 1'b0;
  reg     [           ADDR_W-1:0] araddr = {ADDR_W{1'b0}};
  reg                             arvalid = 1'b0;
  reg                             rready = 1'b0;

  // UNIT INPUTS
  reg                             init_done = 1'b0;
  reg                             reboot_active = 1'b0;
  reg     [`CRS_STASH_FILL_W-1:0] hist_stash_fill = {`CRS_STASH_FILL_W{1'b0}};
  reg     [        `CRS_EV_N-1:0] ev = {`CRS_EV_N{1'b0}};
  reg     [       `CRS_KEY_W-1:0] rule_rd_value = {`CRS_KEY_W{1'b0}};
  reg     [       `CRS_KEY_W-1:0] rule_rd_mask = {`CRS_KEY_W{1'b0}};
  reg     [       `CRS_ACT_W-1:0] rule_rd_action = {`CRS_ACT_W{1'b0}};
  reg     [ `CRS_POL_DEPTH_W-1:0] pol_rd_sigma = {`CRS_POL_DEPTH_W{1'b0}};
  reg     [  `CRS_POL_RATE_W-1:0] pol_rd_rho = {`CRS_POL_RATE_W{1'b0}};
  reg     [  `CRS_POL_RATE_W-1:0] pol_rd_peak = {`CRS_POL_RATE_W{1'b0}};
  reg     [                 31:0] pol_rd_level_c = 32'd0;
  reg     [                 31:0] pol_rd_level_p = 32'd0;
  reg                             rule_hit_valid = 1'b0;
  reg     [      `CRS_RULE_W-1:0] rule_hit_index = {`CRS_RULE_W{1'b0}};
  reg                             rule_hit_policed = 1'b0;
  reg                             rule_bytes_valid = 1'b0;
  reg     [      `CRS_RULE_W-1:0] rule_bytes_index = {`CRS_RULE_W{1'b0}};
  reg     [       `CRS_LEN_W-1:0] rule_bytes_len = {`CRS_LEN_W{1'b0}};
  reg                             tbl_req_ready = 1'b0;
  reg                             tbl_rsp_valid = 1'b0;
  reg     [  `CRS_TBL_DATA_W-1:0] tbl_rsp_data = {`CRS_TBL_DATA_W{1'b0}};

  wire    [            OUT_W-1:0] rtl_out;
  wire    [            OUT_W-1:0] gate_out;

  // RTL outputs the bench itself reacts to
  wire                            rtl_awready;
  wire                            rtl_wready;
  wire                            rtl_bvalid;
  wire    [                  1:0] rtl_bresp;
  wire                            rtl_arready;
  wire                            rtl_rvalid;
  wire                            rtl_tbl_req_valid;
  wire                            rtl_tick;
  wire                            rtl_irq;

  integer                         writes = 0;
  integer                         reads = 0;
  integer                         refused = 0;
  integer                         table_reads = 0;
  integer                         ticks = 0;
  integer                         irq_cycles = 0;
  integer                         response_wait = -1;

  // DESIGNS
  // Each design's outputs are gathered into one vector in the same order.
  crs_csr u_rtl (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (rtl_out[0]),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (rtl_out[1]),
      .s_axil_bresp      (rtl_out[3:2]),
      .s_axil_bvalid     (rtl_out[4]),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (rtl_out[5]),
      .s_axil_rdata      (rtl_out[37:6]),
      .s_axil_rresp      (rtl_out[39:38]),
      .s_axil_rvalid     (rtl_out[40]),
      .s_axil_rready     (rready),
      .init_done         (init_done),
      .reboot_active     (reboot_active),
      .hist_stash_fill   (hist_stash_fill),
      .ev                (ev),
      .cfg_own_mac       (rtl_out[88:41]),
      .cfg_ring_on       (rtl_out[89]),
      .cfg_redbox_on     (rtl_out[90]),
      .cfg_net_id        (rtl_out[93:91]),
      .cfg_sup_da        (rtl_out[101:94]),
      .cfg_node_forget   (rtl_out[117:102]),
      .cfg_hist_forget   (rtl_out[133:118]),
      .cfg_proxy_forget  (rtl_out[149:134]),
      .cfg_reboot        (rtl_out[165:150]),
      .cfg_sup_interval  (rtl_out[181:166]),
      .cfg_maxf_express  (rtl_out[193:182]),
      .cfg_maxf_normal   (rtl_out[205:194]),
      .cfg_quota_express (rtl_out[214:206]),
      .cfg_quota_normal  (rtl_out[223:215]),
      .cfg_default_action(rtl_out[236:224]),
      .rule_wr_valid     (rtl_out[237]),
      .rule_wr_index     (rtl_out[242:238]),
      .rule_wr_value     (rtl_out[370:243]),
      .rule_wr_mask      (rtl_out[498:371]),
      .rule_wr_action    (rtl_out[511:499]),
      .rule_rd_index     (rtl_out[516:512]),
      .rule_rd_value     (rule_rd_value),
      .rule_rd_mask      (rule_rd_mask),
      .rule_rd_action    (rule_rd_action),
      .pol_wr_valid      (rtl_out[517]),
      .pol_wr_index      (rtl_out[522:518]),
      .pol_wr_sigma      (rtl_out[542:523]),
      .pol_wr_rho        (rtl_out[562:543]),
      .pol_wr_peak       (rtl_out[582:563]),
      .pol_rd_index      (rtl_out[587:583]),
      .pol_rd_sigma      (pol_rd_sigma),
      .pol_rd_rho        (pol_rd_rho),
      .pol_rd_peak       (pol_rd_peak),
      .pol_rd_level_c    (pol_rd_level_c),
      .pol_rd_level_p    (pol_rd_level_p),
      .rule_hit_valid    (rule_hit_valid),
      .rule_hit_index    (rule_hit_index),
      .rule_hit_policed  (rule_hit_policed),
      .rule_bytes_valid  (rule_bytes_valid),
      .rule_bytes_index  (rule_bytes_index),
      .rule_bytes_len    (rule_bytes_len),
      .tbl_req_valid     (rtl_out[588]),
      .tbl_req_ready     (tbl_req_ready),
      .tbl_req_table     (rtl_out[590:589]),
      .tbl_req_slot      (rtl_out[601:591]),
      .tbl_rsp_valid     (tbl_rsp_valid),
      .tbl_rsp_data      (tbl_rsp_data),
      .tick              (rtl_out[602]),
      .irq               (rtl_out[603])
  );

  crs_csr_gates u_gates (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (gate_out[0]),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (gate_out[1]),
      .s_axil_bresp      (gate_out[3:2]),
      .s_axil_bvalid     (gate_out[4]),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (gate_out[5]),
      .s_axil_rdata      (gate_out[37:6]),
      .s_axil_rresp      (gate_out[39:38]),
      .s_axil_rvalid     (gate_out[40]),
      .s_axil_rready     (rready),
      .init_done         (init_done),
      .reboot_active     (reboot_active),
      .hist_stash_fill   (hist_stash_fill),
      .ev                (ev),
      .cfg_own_mac       (gate_out[88:41]),
      .cfg_ring_on       (gate_out[89]),
      .cfg_redbox_on     (gate_out[90]),
      .cfg_net_id        (gate_out[93:91]),
      .cfg_sup_da        (gate_out[101:94]),
      .cfg_node_forget   (gate_out[117:102]),
      .cfg_hist_forget   (gate_out[133:118]),
      .cfg_proxy_forget  (gate_out[149:134]),
      .cfg_reboot        (gate_out[165:150]),
      .cfg_sup_interval  (gate_out[181:166]),
      .cfg_maxf_express  (gate_out[193:182]),
      .cfg_maxf_normal   (gate_out[205:194]),
      .cfg_quota_express (gate_out[214:206]),
      .cfg_quota_normal  (gate_out[223:215]),
      .cfg_default_action(gate_out[236:224]),
      .rule_wr_valid     (gate_out[237]),
      .rule_wr_index     (gate_out[242:238]),
      .rule_wr_value     (gate_out[370:243]),
      .rule_wr_mask      (gate_out[498:371]),
      .rule_wr_action    (gate_out[511:499]),
      .rule_rd_index     (gate_out[516:512]),
      .rule_rd_value     (rule_rd_value),
      .rule_rd_mask      (rule_rd_mask),
      .rule_rd_action    (rule_rd_action),
      .pol_wr_valid      (gate_out[517]),
      .pol_wr_index      (gate_out[522:518]),
      .pol_wr_sigma      (gate_out[542:523]),
      .pol_wr_rho        (gate_out[562:543]),
      .pol_wr_peak       (gate_out[582:563]),
      .pol_rd_index      (gate_out[587:583]),
      .pol_rd_sigma      (pol_rd_sigma),
      .pol_rd_rho        (pol_rd_rho),
      .pol_rd_peak       (pol_rd_peak),
      .pol_rd_level_c    (pol_rd_level_c),
      .pol_rd_level_p    (pol_rd_level_p),
      .rule_hit_valid    (rule_hit_valid),
      .rule_hit_index    (rule_hit_index),
      .rule_hit_policed  (rule_hit_policed),
      .rule_bytes_valid  (rule_bytes_valid),
      .rule_bytes_index  (rule_bytes_index),
      .rule_bytes_len    (rule_bytes_len),
      .tbl_req_valid     (gate_out[588]),
      .tbl_req_ready     (tbl_req_ready),
      .tbl_req_table     (gate_out[590:589]),
      .tbl_req_slot      (gate_out[601:591]),
      .tbl_rsp_valid     (tbl_rsp_valid),
      .tbl_rsp_data      (tbl_rsp_data),
      .tick              (gate_out[602]),
      .irq               (gate_out[603])
  );

  assign rtl_awready = rtl_out[0];
  assign rtl_wready = rtl_out[1];
  assign rtl_bresp = rtl_out[3:2];
  assign rtl_bvalid = rtl_out[4];
  assign rtl_arready = rtl_out[5];
  assign rtl_rvalid = rtl_out[40];
  assign rtl_tbl_req_valid = rtl_out[588];
  assign rtl_tick = rtl_out[602];
  assign rtl_irq = rtl_out[603];

  // COMPARISON
  // Every output of the register block is reset, so all of them must be known and equal from
  // the first cycle after reset.
  always @(negedge clk) begin
    if (rst_n) begin
      if (^gate_out === 1'bx) begin
        errors = errors + 1;
        if (errors < 10) $display("ERROR cycle %0d: unknown output from the netlist", cycle);
      end else if (gate_out !== rtl_out) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "ERROR cycle %0d: outputs differ in bits %h (AXI bits 40:0, configuration 236:41)",
              cycle,
              gate_out ^ rtl_out
          );
      end
      if (rtl_tick) ticks = ticks + 1;
      if (rtl_irq) irq_cycles = irq_cycles + 1;
    end
  end

  // RESPONSE READY
  always @(posedge clk) begin
    bready <= draw(4) != 0;
    rready <= draw(4) != 0;
  end

  // LOOKUP SIDE
  // Event lines pulse sparsely, rule hits and byte counts come at random, and the table read
  // port answers every accepted request after up to 24 cycles. Init ends INIT_CYCLES after reset.
  integer init_count = 0;
  integer word;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_count <= 0;
      init_done <= 1'b0;
      tbl_req_ready <= 1'b0;
      tbl_rsp_valid <= 1'b0;
      response_wait = -1;
    end else begin
      init_count <= init_count + 1;
      init_done  <= init_count >= INIT_CYCLES;
      if (draw(512) == 0) reboot_active <= !reboot_active;
      hist_stash_fill <= draw(9);
      for (word = 0; word < `CRS_EV_N; word = word + 16)
      ev[word+:16] <= $random(
          seed
      ) & $random(
          seed
      ) & $random(
          seed
      ) & $random(
          seed
      ) & $random(
          seed
      ) & $random(
          seed
      );
      rule_hit_valid <= draw(3) == 0;
      rule_hit_index <= draw(`CRS_RULES);
      rule_hit_policed <= draw(4) == 0;
      rule_bytes_valid <= draw(3) == 0;
      rule_bytes_index <= draw(`CRS_RULES);
      rule_bytes_len <= 60 + draw(1477);
      rule_rd_value <= {$random(seed), $random(seed), $random(seed), $random(seed)};
      rule_rd_mask <= {$random(seed), $random(seed), $random(seed), $random(seed)};
      rule_rd_action <= $random(seed);
      pol_rd_sigma <= $random(seed);
      pol_rd_rho <= $random(seed);
      pol_rd_peak <= $random(seed);
      pol_rd_level_c <= $random(seed);
      pol_rd_level_p <= $random(seed);

      tbl_req_ready <= draw(3) == 0;
      tbl_rsp_valid <= 1'b0;
      if (rtl_tbl_req_valid && tbl_req_ready) response_wait = 1 + draw(24);
      if (response_wait == 0) begin
        tbl_rsp_valid <= 1'b1;
        for (word = 0; word < `CRS_TBL_DATA_W; word = word + 32)
        tbl_rsp_data[word+:32] <= $random(seed);
        table_reads = table_reads + 1;
      end
      if (response_wait >= 0) response_wait = response_wait - 1;
    end
  end

  // REGISTER ACCESS
  // Addresses favour the plain registers and the staging and command registers, and also reach
  // the counters and unmapped words. The write and read channels run side by side.
  function [ADDR_W-1:0] random_address(input integer dummy);
    begin
      case (draw(
          8
      ))
        0, 1, 2, 3: random_address = draw(64) * 4;
        4: random_address = `CRS_REG_COUNTER + draw(112) * 4;
        5: random_address = `CRS_REG_RULE_COUNTERS + draw(`CRS_RULES * 4) * 4;
        6: random_address = `CRS_REG_TBL_CMD + draw(11) * 4;
        default: random_address = {$random(seed)} & 12'hFFC;
      endcase
    end
  endfunction

  function [31:0] random_value(input [ADDR_W-1:0] address);
    begin
      case (address)
        `CRS_REG_TICK: random_value = draw(40);
        `CRS_REG_POL_PEAK: random_value = draw(1 << 17);
        `CRS_REG_SUP_INTERVAL, `CRS_REG_REBOOT: random_value = draw(8);
        `CRS_REG_RULE_CMD, `CRS_REG_POL_CMD: random_value = (draw(2) << 8) | draw(`CRS_RULES);
        `CRS_REG_POL_RHO: random_value = draw(1 << 16);
        `CRS_REG_TBL_CMD: random_value = (draw(2048) << 16) | draw(4);
        default: random_value = $random(seed);
      endcase
    end
  endfunction

  function [ADDR_W-1:0] writable_address(input integer dummy);
    begin
      case (draw(
          12
      ))
        0: writable_address = `CRS_REG_MODE + draw(10) * 4;
        1: writable_address = `CRS_REG_MAXF_EXP + draw(4) * 4;
        2: writable_address = `CRS_REG_IRQ_STATUS + draw(2) * 4;
        3, 4: writable_address = `CRS_REG_RULE_VALUE + draw(8) * 4;
        5, 6: writable_address = `CRS_REG_RULE_ACTION + draw(3) * 4;
        7, 8: writable_address = `CRS_REG_POL_SIGMA + draw(4) * 4;
        9: writable_address = `CRS_REG_TBL_CMD;
        default: writable_address = `CRS_REG_TICK;
      endcase
    end
  endfunction

  task write_register;
    reg [ADDR_W-1:0] address;
    begin
      address = (draw(4) == 0) ? random_address(0) : writable_address(0);
      awaddr <= address;
      wdata  <= random_value(address);
      wstrb  <= (draw(4) == 0) ? draw(16) : 4'hF;
      fork
        begin
          repeat (draw(3)) @(posedge clk);
          awvalid <= 1'b1;
          @(posedge clk);
          while (!rtl_awready) @(posedge clk);
          awvalid <= 1'b0;
        end
        begin
          repeat (draw(3)) @(posedge clk);
          wvalid <= 1'b1;
          @(posedge clk);
          while (!rtl_wready) @(posedge clk);
          wvalid <= 1'b0;
        end
      join
      while (!(rtl_bvalid && bready)) @(posedge clk);
      writes = writes + 1;
      if (rtl_bresp != 2'b00) refused = refused + 1;
    end
  endtask

  task read_register;
    begin
      araddr  <= random_address(0);
      arvalid <= 1'b1;
      @(posedge clk);
      while (!rtl_arready) @(posedge clk);
      arvalid <= 1'b0;
      @(posedge clk);
      while (!(rtl_rvalid && rready)) @(posedge clk);
      reads = reads + 1;
    end
  endtask

  // SEQUENCE
  integer access;
  initial begin
    release_reset();
    repeat (INIT_CYCLES / 2) @(posedge clk);
    fork
      for (access = 0; access < ACCESSES; access = access + 1) begin
        write_register();
        repeat (draw(4)) @(posedge clk);
      end
      repeat (ACCESSES) begin
        read_register();
        repeat (draw(4)) @(posedge clk);
      end
    join

    // Reset once more with accesses in flight, then read and write again.
    fork
      write_register();
      read_register();
    join_none
    repeat (1 + draw(4)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    disable fork;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    rst_n   <= 1'b1;
    repeat (INIT_CYCLES / 2) @(posedge clk);
    repeat (ACCESSES / 5) begin
      fork
        write_register();
        read_register();
      join
    end

    repeat (40) @(posedge clk);
    $display(
        "%0d cycles, %0d writes (%0d refused), %0d reads, %0d table reads, %0d ticks, %0d cycles of irq, %0d mismatches",
        cycle, writes, refused, reads, table_reads, ticks, irq_cycles, errors);
    finish_test(
        errors == 0 && writes > ACCESSES && reads > ACCESSES && refused > 0 &&
                table_reads > 0 && ticks > 0 && irq_cycles > 0);
  end

endmodule
