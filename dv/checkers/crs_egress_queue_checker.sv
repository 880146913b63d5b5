// Assertions bound into every crs_egress_queue instance.
`include "crs_defs.vh"

module crs_egress_queue_checker #(
    parameter int PORT = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [ `CRS_PHASE_W-1:0] phase,
    input logic                     in_valid,
    input logic [    `CRS_XW_W-1:0] in_data,
    input logic [  `CRS_PORT_W-1:0] in_src,
    input logic                     alloc,
    input logic [  `CRS_PAGE_W-1:0] free_head,
    input logic [    `CRS_PAGE_W:0] free_count,
    input logic [    `CRS_PAGE_W:0] used_express,
    input logic [    `CRS_PAGE_W:0] used_normal,
    input logic [   `CRS_QUOTA_W:0] reserved_express,
    input logic [   `CRS_QUOTA_W:0] reserved_normal,
    input logic                     push,
    input logic [  `CRS_PAGE_W-1:0] push_first,
    input logic                     store_desc,
    input logic [              3:0] pend_valid,
    input logic [4*`CRS_PAGE_W-1:0] pend_page,
    input logic                     wr_word,
    input logic                     wr_desc,
    input logic                     rd_grant,
    input logic                     sram_ce_reg,
    input logic                     sram_we_reg,
    input logic [             11:0] sram_addr_reg,
    input logic                     fifo_valid,
    input logic                     fifo_ready,
    input logic                     adm_valid,
    input logic                     adm_refused,
    input logic [  `CRS_PORT_W-1:0] adm_src,
    input logic [              2:0] ev
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CALENDAR
  logic [`CRS_PHASE_W-1:0] prev_phase;
  assign prev_phase = phase - 1'b1;

  a_free_cycle :
  assert property (prev_phase == 0 |-> !in_valid);

  a_source :
  assert property (in_valid |-> in_src == `CRS_PORT_W'(PORT - prev_phase));

  // INPUT FRAMING
  logic [3:0] in_frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= '0;
    end else if (in_valid) begin
      in_frame_q[in_src] <= !in_data[`CRS_XW_LAST];
    end
  end

  a_first_outside_frame :
  assert property (in_valid && in_data[`CRS_XW_FIRST] |-> !in_frame_q[in_src]);

  a_rest_inside_frame :
  assert property (in_valid && !in_data[`CRS_XW_FIRST] |-> in_frame_q[in_src]);

  // ADMISSION RESULTS
  // The result follows its first word by exactly one cycle, so the two implications together
  // give every first word exactly one result.
  a_result_for_first :
  assert property (in_valid && in_data[`CRS_XW_FIRST] |=> adm_valid && adm_src == $past(in_src));

  a_result_needs_first :
  assert property (adm_valid |-> $past(in_valid && in_data[`CRS_XW_FIRST]));

  a_refused_is_drop :
  assert property ((adm_valid && adm_refused) == (ev[0] || ev[1]));

  // PAGE ACCOUNTING
  a_free_list_underflow :
  assert property (alloc |-> free_count != 0);

  a_reservations_backed :
  assert property (int'(free_count) >= int'(reserved_express) + int'(reserved_normal));

  a_pages_conserved :
  assert property (used_express + used_normal + free_count == `CRS_PAGES);

  // BUFFER PORT
  a_one_access :
  assert property ($countones({wr_word, wr_desc, rd_grant}) <= 1);

  a_descriptor_not_lost :
  assert property (store_desc |->
      !pend_valid[in_src] || (push && push_first == pend_page[in_src*`CRS_PAGE_W+:`CRS_PAGE_W]));

  a_fifo_room :
  assert property (fifo_valid |-> fifo_ready);

  // READS FOLLOW WRITES
  // Every word read must have been written since its page was last taken from the free list.
  logic [`CRS_BUF_WORDS-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (sram_ce_reg && sram_we_reg) begin
        written_q[sram_addr_reg] <= 1'b1;
      end
      if (alloc) begin
        written_q[{free_head, 4'd0}+:`CRS_PAGE_WORDS] <= '0;
      end
    end
  end

  a_read_after_write :
  assert property (sram_ce_reg && !sram_we_reg |-> written_q[sram_addr_reg]);

endmodule

bind crs_egress_queue crs_egress_queue_checker #(
    .PORT(PORT)
) u_egress_queue_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .phase           (phase),
    .in_valid        (in_valid),
    .in_data         (in_data),
    .in_src          (in_src),
    .alloc           (alloc),
    .free_head       (free_head),
    .free_count      (free_count),
    .used_express    (used_express),
    .used_normal     (used_normal),
    .reserved_express(reserved_express),
    .reserved_normal (reserved_normal),
    .push            (push),
    .push_first      (push_first),
    .store_desc      (u_writer.store_desc),
    .pend_valid      (pend_valid),
    .pend_page       (pend_page),
    .wr_word         (wr_word),
    .wr_desc         (wr_desc),
    .rd_grant        (rd_grant),
    .sram_ce_reg     (sram_ce_reg),
    .sram_we_reg     (sram_we_reg),
    .sram_addr_reg   (sram_addr_reg),
    .fifo_valid      (fifo_valid),
    .fifo_ready      (fifo_ready),
    .adm_valid       (adm_valid),
    .adm_refused     (adm_refused),
    .adm_src         (adm_src),
    .ev              (ev)
);
