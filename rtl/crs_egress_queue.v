// Egress queue of one output: paged 16 KiB buffer with express and normal queues.
`include "crs_defs.vh"

module crs_egress_queue #(
    parameter integer PORT = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [  `CRS_LEN_W-1:0] cfg_maxf_express,
    input wire [  `CRS_LEN_W-1:0] cfg_maxf_normal,
    input wire [`CRS_QUOTA_W-1:0] cfg_quota_express,
    input wire [`CRS_QUOTA_W-1:0] cfg_quota_normal,

    input wire [`CRS_PHASE_W-1:0] phase,
    input wire                    in_valid,
    input wire [   `CRS_XW_W-1:0] in_data,
    input wire [ `CRS_PORT_W-1:0] in_src,

    output wire                 m_valid,
    input  wire                 m_ready,
    output wire [`CRS_QW_W-1:0] m_data,

    output wire                   adm_valid,
    output wire                   adm_refused,
    output wire [`CRS_PORT_W-1:0] adm_src,

    output wire [2:0] ev
);

  localparam integer PAGE_W = `CRS_PAGE_W;
  localparam integer LEN_W = `CRS_LEN_W;
  localparam integer QUOTA_W = `CRS_QUOTA_W;
  localparam integer WORD_W = `CRS_BUF_WORD_W;
  localparam integer ADDR_W = `CRS_BUF_ADDR_W;
  localparam integer WORDS_W = `CRS_BUF_FRAME_WORDS_W;
  localparam integer DESC_W = `CRS_BD_FIELDS_W;
  localparam integer CTXS = `CRS_NPORTS;
  localparam integer FIFO_DEPTH = 4;

  // The queue finds its free buffer cycles from in_valid, so the calendar phase is only
  // observed by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CRS_PHASE_W-1:0] unused_phase = phase;
  /* verilator lint_on UNUSEDSIGNAL */

  // PAGE MANAGER
  wire [     QUOTA_W-1:0] need_express;
  wire [     QUOTA_W-1:0] need_normal;
  wire                    admit_ok_express;
  wire                    admit_ok_normal;
  wire                    admit;
  wire                    admit_express;
  wire                    admit_last;
  wire                    alloc;
  wire                    alloc_express;
  wire [      PAGE_W-1:0] alloc_link_page;
  wire [      PAGE_W-1:0] free_head;
  wire                    spare_return;
  wire                    spare_return_express;
  wire [     QUOTA_W-1:0] spare_return_count;
  wire                    push;
  wire                    push_express;
  wire [      PAGE_W-1:0] push_page;
  wire                    join_valid;
  wire                    join_express;
  wire [      PAGE_W-1:0] join_page;
  wire                    dequeue;
  wire                    dequeue_express;
  wire                    queue_express_ready;
  wire                    queue_normal_ready;
  wire                    queue_express_wait;
  wire                    queue_normal_wait;
  wire [      PAGE_W-1:0] queue_express_head;
  wire [      PAGE_W-1:0] queue_normal_head;
  wire                    link_req;
  wire [      PAGE_W-1:0] link_addr;
  wire                    link_grant;
  wire [      PAGE_W-1:0] link_data;
  // Page counts and the FIFO ready are observed by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        PAGE_W:0] free_count;
  wire [        PAGE_W:0] used_express;
  wire [        PAGE_W:0] used_normal;
  wire [       QUOTA_W:0] reserved_express;
  wire [       QUOTA_W:0] reserved_normal;
  wire                    fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  crs_egress_queue_pages u_pages (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_maxf_express    (cfg_maxf_express),
      .cfg_maxf_normal     (cfg_maxf_normal),
      .cfg_quota_express   (cfg_quota_express),
      .cfg_quota_normal    (cfg_quota_normal),
      .need_express        (need_express),
      .need_normal         (need_normal),
      .admit_ok_express    (admit_ok_express),
      .admit_ok_normal     (admit_ok_normal),
      .admit               (admit),
      .admit_express       (admit_express),
      .admit_last          (admit_last),
      .alloc               (alloc),
      .alloc_express       (alloc_express),
      .alloc_link_page     (alloc_link_page),
      .free_head           (free_head),
      .spare_return        (spare_return),
      .spare_return_express(spare_return_express),
      .spare_return_count  (spare_return_count),
      .push                (push),
      .push_express        (push_express),
      .push_page           (push_page),
      .join_valid          (join_valid),
      .join_express        (join_express),
      .join_page           (join_page),
      .dequeue             (dequeue),
      .dequeue_express     (dequeue_express),
      .queue_express_ready (queue_express_ready),
      .queue_normal_ready  (queue_normal_ready),
      .queue_express_wait  (queue_express_wait),
      .queue_normal_wait   (queue_normal_wait),
      .queue_express_head  (queue_express_head),
      .queue_normal_head   (queue_normal_head),
      .link_req            (link_req),
      .link_addr           (link_addr),
      .link_grant          (link_grant),
      .link_data           (link_data),
      .free_count          (free_count),
      .used_express        (used_express),
      .used_normal         (used_normal),
      .reserved_express    (reserved_express),
      .reserved_normal     (reserved_normal)
  );

  // WRITER
  wire                    wr_word;
  wire                    wr_desc;
  wire [      ADDR_W-1:0] wr_addr;
  wire [      WORD_W-1:0] wr_data;
  wire [        CTXS-1:0] ctx_valid;
  wire [ CTXS*PAGE_W-1:0] ctx_first_page;
  wire [        CTXS-1:0] ctx_done;
  wire [CTXS*WORDS_W-1:0] ctx_words;
  wire [  CTXS*LEN_W-1:0] ctx_len;
  wire [        CTXS-1:0] ctx_err;
  wire [        CTXS-1:0] ctx_held;
  wire [  CTXS*LEN_W-1:0] ctx_plen;
  wire [ CTXS*DESC_W-1:0] ctx_desc;
  wire [        CTXS-1:0] pend_valid;
  wire [ CTXS*PAGE_W-1:0] pend_page;
  wire                    drop_express;
  wire                    drop_normal;

  crs_egress_queue_writer #(
      .PORT(PORT)
  ) u_writer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (in_valid),
      .in_data             (in_data),
      .in_src              (in_src),
      .need_express        (need_express),
      .need_normal         (need_normal),
      .admit_ok_express    (admit_ok_express),
      .admit_ok_normal     (admit_ok_normal),
      .admit               (admit),
      .admit_express       (admit_express),
      .admit_last          (admit_last),
      .alloc               (alloc),
      .alloc_express       (alloc_express),
      .alloc_link_page     (alloc_link_page),
      .free_head           (free_head),
      .spare_return        (spare_return),
      .spare_return_express(spare_return_express),
      .spare_return_count  (spare_return_count),
      .join_valid          (join_valid),
      .join_express        (join_express),
      .join_page           (join_page),
      .push                (push),
      .push_page           (push_page),
      .wr_word             (wr_word),
      .wr_desc             (wr_desc),
      .wr_addr             (wr_addr),
      .wr_data             (wr_data),
      .ctx_valid           (ctx_valid),
      .ctx_first_page      (ctx_first_page),
      .ctx_done            (ctx_done),
      .ctx_words           (ctx_words),
      .ctx_len             (ctx_len),
      .ctx_err             (ctx_err),
      .ctx_held            (ctx_held),
      .ctx_plen            (ctx_plen),
      .ctx_desc            (ctx_desc),
      .pend_valid          (pend_valid),
      .pend_page           (pend_page),
      .drop_express        (drop_express),
      .drop_normal         (drop_normal),
      .adm_valid           (adm_valid),
      .adm_refused         (adm_refused),
      .adm_src             (adm_src)
  );

  // READER
  wire                 rd_req;
  wire [   ADDR_W-1:0] rd_addr;
  wire                 rd_grant;
  wire [   WORD_W-1:0] rdata;
  wire                 fifo_valid;
  wire [`CRS_QW_W-1:0] fifo_data;
  wire                 drop_held_err;

  crs_egress_queue_reader #(
      .PORT      (PORT),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_reader (
      .clk                (clk),
      .rst_n              (rst_n),
      .queue_express_ready(queue_express_ready),
      .queue_normal_ready (queue_normal_ready),
      .queue_express_wait (queue_express_wait),
      .queue_normal_wait  (queue_normal_wait),
      .queue_express_head (queue_express_head),
      .queue_normal_head  (queue_normal_head),
      .dequeue            (dequeue),
      .dequeue_express    (dequeue_express),
      .ctx_valid          (ctx_valid),
      .ctx_first_page     (ctx_first_page),
      .ctx_done           (ctx_done),
      .ctx_words          (ctx_words),
      .ctx_len            (ctx_len),
      .ctx_err            (ctx_err),
      .ctx_held           (ctx_held),
      .ctx_plen           (ctx_plen),
      .ctx_desc           (ctx_desc),
      .pend_valid         (pend_valid),
      .pend_page          (pend_page),
      .link_req           (link_req),
      .link_addr          (link_addr),
      .link_grant         (link_grant),
      .link_data          (link_data),
      .push               (push),
      .push_express       (push_express),
      .push_page          (push_page),
      .rd_req             (rd_req),
      .rd_addr            (rd_addr),
      .rd_grant           (rd_grant),
      .rdata              (rdata),
      .out_valid          (fifo_valid),
      .out_data           (fifo_data),
      .out_ready          (m_ready),
      .out_pop            (m_valid && m_ready),
      .drop_held_err      (drop_held_err)
  );

  // BUFFER PORT
  // Crossbar words first, then pending descriptors, then the reader.
  assign rd_grant = rd_req && !wr_word && !wr_desc;

  reg              sram_ce_reg;
  reg              sram_we_reg;
  reg [ADDR_W-1:0] sram_addr_reg;
  reg [WORD_W-1:0] sram_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sram_ce_reg <= 1'b0;
      sram_we_reg <= 1'b0;
    end else begin
      sram_ce_reg <= wr_word || wr_desc || rd_grant;
      sram_we_reg <= wr_word || wr_desc;
    end
  end

  always @(posedge clk) begin
    sram_addr_reg  <= (wr_word || wr_desc) ? wr_addr : rd_addr;
    sram_wdata_reg <= wr_data;
  end

  crs_ram_sp #(
      .DEPTH(`CRS_BUF_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (sram_ce_reg),
      .we   (sram_we_reg),
      .addr (sram_addr_reg),
      .wdata(sram_wdata_reg),
      .rdata(rdata)
  );

  // EDITOR FIFO
  crs_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(`CRS_QW_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_valid),
      .s_ready(fifo_ready),
      .s_data (fifo_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  assign ev = {drop_held_err, drop_normal, drop_express};

endmodule
