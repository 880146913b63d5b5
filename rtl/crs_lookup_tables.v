// Node and proxy tables of the lookup engine, with learning and proxy sequence counters.
`include "crs_defs.vh"

module crs_lookup_tables (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`CRS_STAMP_W-1:0] now,
    input  wire [            15:0] own_seq,
    input  wire [`CRS_STAMP_W-1:0] cfg_node_forget,
    input  wire [`CRS_STAMP_W-1:0] cfg_proxy_forget,
    output wire                    init_done,
    output wire                    node_room,
    output wire                    proxy_room,

    input wire                   lk1_valid,   // first read, one cycle after issue
    input wire                   lk1_header,
    input wire [`CRS_PORT_W-1:0] lk1_port,
    input wire                   lk1_hsr,
    input wire                   lk1_good,
    input wire [           47:0] lk1_da,
    input wire [           47:0] lk1_sa,

    input wire                   lk2_valid,   // second read, two cycles after issue
    input wire                   lk2_header,
    input wire [`CRS_PORT_W-1:0] lk2_port,
    input wire [           47:0] lk2_da,
    input wire [           47:0] lk2_sa,

    input wire                   upd_valid,      // learning, three cycles after issue
    input wire                   upd_header,
    input wire [`CRS_PORT_W-1:0] upd_port,
    input wire                   upd_hsr,
    input wire                   upd_good,
    input wire [           47:0] upd_sa,
    input wire                   upd_ring_on,
    input wire                   upd_redbox_on,
    input wire                   upd_reboot,
    input wire                   upd_da_own,
    input wire                   upd_cls_ring,   // classifier leaves a ring output
    input wire [            1:0] ring_learn,     // per ring port, last header may learn
    input wire                   relocate_slot,  // issue slot that no op takes

    input wire                       sup_issue,  // supervision op granted
    input wire [     `CRS_SUP_W-1:0] sup_data,
    input wire                       tbl_issue,  // table read granted
    input wire [     `CRS_TBL_W-1:0] tbl_table,
    input wire [`CRS_TBL_SLOT_W-1:0] tbl_slot,

    input wire                    hist_read_valid,  // history slot read result
    input wire                    hist_read_live,
    input wire [            47:0] hist_read_mac,
    input wire [            15:0] hist_read_base,
    input wire [`CRS_STAMP_W-1:0] hist_read_age,
    input wire [           191:0] hist_read_maps,   // forward, interlink, host

    output reg                       tbl_rsp_valid,
    output reg [`CRS_TBL_DATA_W-1:0] tbl_rsp_data,

    input  wire        sup_walk_start,
    output wire        sup_proxy_valid,
    output wire [47:0] sup_proxy_mac,
    input  wire        sup_proxy_ready,
    output wire        sup_walk_done,

    output reg        res_da_node,         // four cycles after issue
    output reg        res_sa_node,
    output reg        res_da_proxy,
    output reg        res_sa_proxy,
    output reg        res_sa_provisional,
    output reg        res_learned,
    output reg [15:0] res_proxy_seq,
    output reg        node_refused,
    output reg        proxy_refused
);

  localparam STAMP_W = `CRS_STAMP_W;
  localparam SEQ_W = 16;
  localparam COUNT_W = `CRS_NODE_COUNT_W;
  localparam NODE_ROW_W = `CRS_NODE_ROW_W;
  localparam PROXY_ROW_W = `CRS_PROXY_ROW_W;
  localparam WAYS = `CRS_WAYS;
  localparam STASH = `CRS_STASH;
  localparam STASH_W = 3;

  localparam NODE_DATA_W = `CRS_NODE_DATA_W;
  localparam N_COUNT = `CRS_N_COUNT;
  localparam N_STAMP = `CRS_N_STAMP;
  localparam N_SEEN = `CRS_N_SEEN;
  localparam N_SUP = `CRS_N_SUP;
  localparam N_REDBOX_VALID = `CRS_N_REDBOX_VALID;
  localparam N_REDBOX = `CRS_N_REDBOX;
  localparam NODE_ENTRY_W = 1 + 48 + NODE_DATA_W;
  localparam NODE_LIVE_W = 9;
  localparam [NODE_LIVE_W-1:0] NODE_LIMIT = `CRS_NODE_ENTRIES;

  localparam PROXY_DATA_W = `CRS_PROXY_DATA_W;
  localparam P_COUNTER = `CRS_P_COUNTER;
  localparam P_STAMP = `CRS_P_STAMP;
  localparam P_PROV = `CRS_P_PROV;
  localparam P_MARK = `CRS_P_MARK;
  localparam PROXY_ENTRY_W = 1 + 48 + PROXY_DATA_W;
  localparam PROXY_LIVE_W = 10;
  localparam [PROXY_LIVE_W-1:0] PROXY_LIMIT = `CRS_PROXY_ENTRIES;

  wire        lk1_ring = (lk1_port == `CRS_PORT_A) || (lk1_port == `CRS_PORT_B);
  wire        lk2_ring = (lk2_port == `CRS_PORT_A) || (lk2_port == `CRS_PORT_B);
  wire        upd_ring = (upd_port == `CRS_PORT_A) || (upd_port == `CRS_PORT_B);
  wire        upd_inter = upd_port == `CRS_PORT_INTER;
  wire        upd_port_b = upd_port == `CRS_PORT_B;

  // SUPERVISION OP PIPELINE
  // A supervision op reads the node table one cycle after issue and writes it
  // two cycles later, in the same stages as a frame op.
  reg         sup1_valid_reg;
  reg         sup2_valid_reg;
  reg         sup3_valid_reg;
  reg         sup1_port_b_reg;
  reg  [47:0] sup1_mac_reg;
  reg  [47:0] sup1_redbox_reg;
  reg         sup1_redbox_valid_reg;
  reg         sup3_port_b_reg;
  reg  [47:0] sup3_mac_reg;
  reg  [47:0] sup3_redbox_reg;
  reg         sup3_redbox_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sup1_valid_reg <= 1'b0;
      sup2_valid_reg <= 1'b0;
      sup3_valid_reg <= 1'b0;
    end else begin
      sup1_valid_reg <= sup_issue;
      sup2_valid_reg <= sup1_valid_reg;
      sup3_valid_reg <= sup2_valid_reg;
    end
  end

  // Supervision ops are rare, so their registers load through clock gates.
  wire sup1_clk;
  wire sup3_clk;

  crs_clock_gate u_sup1_gate (
      .clk      (clk),
      .enable   (sup_issue),
      .gated_clk(sup1_clk)
  );

  crs_clock_gate u_sup3_gate (
      .clk      (clk),
      .enable   (sup2_valid_reg),
      .gated_clk(sup3_clk)
  );

  always @(posedge sup1_clk) begin
    sup1_port_b_reg       <= sup_data[`CRS_SUP_PORT];
    sup1_mac_reg          <= sup_data[`CRS_SUP_NODE];
    sup1_redbox_reg       <= sup_data[`CRS_SUP_REDBOX];
    sup1_redbox_valid_reg <= sup_data[`CRS_SUP_REDBOX_VALID];
  end

  always @(posedge sup3_clk) begin
    sup3_port_b_reg       <= sup1_port_b_reg;
    sup3_mac_reg          <= sup1_mac_reg;
    sup3_redbox_reg       <= sup1_redbox_valid_reg ? sup1_redbox_reg : 48'd0;
    sup3_redbox_valid_reg <= sup1_redbox_valid_reg;
  end

  // TABLE WINDOW
  wire                     tbl1_node_read;
  wire                     tbl1_proxy_read;
  wire [  PROXY_ROW_W-1:0] tbl1_row;
  wire                     peek_stash;
  wire [              1:0] peek_way;
  wire [      STASH_W-1:0] peek_index;
  wire [ NODE_ENTRY_W-1:0] node_peek;
  wire [PROXY_ENTRY_W-1:0] proxy_peek;

  crs_lookup_tables_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .tbl_issue      (tbl_issue),
      .tbl_table      (tbl_table),
      .tbl_slot       (tbl_slot),
      .node_read      (tbl1_node_read),
      .proxy_read     (tbl1_proxy_read),
      .read_row       (tbl1_row),
      .peek_stash     (peek_stash),
      .peek_way       (peek_way),
      .peek_index     (peek_index),
      .node_peek      (node_peek),
      .proxy_peek     (proxy_peek),
      .hist_read_valid(hist_read_valid),
      .hist_read_live (hist_read_live),
      .hist_read_mac  (hist_read_mac),
      .hist_read_base (hist_read_base),
      .hist_read_age  (hist_read_age),
      .hist_read_maps (hist_read_maps),
      .tbl_rsp_valid  (tbl_rsp_valid),
      .tbl_rsp_data   (tbl_rsp_data)
  );

  // READ SCHEDULE
  // Headers read the node table on DA, then ring headers on SA. Ring ends of
  // frame read it on SA to learn. Every header reads the proxy table on SA,
  // then on DA.
  wire node_read1 = lk1_valid && (lk1_header ? (lk1_port != `CRS_PORT_INTER) :
      (lk1_ring && lk1_hsr && lk1_good));
  wire node_read2 = lk2_valid && lk2_header && lk2_ring;
  wire proxy_read1 = lk1_valid && lk1_header;
  wire proxy_read2 = lk2_valid && lk2_header;

  // Ops between their first read result and their write hold the sweeps off.
  wire sweep_hold = lk2_valid || upd_valid || sup2_valid_reg || sup3_valid_reg;

  // AGE CHECK
  wire [WAYS*NODE_DATA_W-1:0] node_way_data;
  wire [STASH*NODE_DATA_W-1:0] node_stash_data;
  wire [WAYS-1:0] node_fresh;
  wire [STASH-1:0] node_stash_fresh;
  wire [WAYS*STAMP_W-1:0] node_way_age;
  wire [STASH*STAMP_W-1:0] node_stash_age;
  wire [WAYS*PROXY_DATA_W-1:0] proxy_way_data;
  wire [STASH*PROXY_DATA_W-1:0] proxy_stash_data;
  wire [WAYS-1:0] proxy_fresh;
  wire [WAYS-1:0] proxy_keep;
  wire [STASH-1:0] proxy_stash_fresh;
  wire [STASH-1:0] proxy_stash_keep;
  wire [WAYS*STAMP_W-1:0] proxy_way_age;
  wire [STASH*STAMP_W-1:0] proxy_stash_age;
  wire [WAYS-1:0] node_keep;
  wire [STASH-1:0] node_stash_keep;

  crs_lookup_tables_age #(
      .DATA_W   (NODE_DATA_W),
      .STAMP_AT (N_STAMP),
      .TWO_PORTS(1),
      .SEEN_AT  (N_SEEN)
  ) u_node_age (
      .now        (now),
      .forget     (cfg_node_forget),
      .way_data   (node_way_data),
      .stash_data (node_stash_data),
      .way_fresh  (node_fresh),
      .way_keep   (node_keep),
      .way_age    (node_way_age),
      .stash_fresh(node_stash_fresh),
      .stash_keep (node_stash_keep),
      .stash_age  (node_stash_age)
  );

  crs_lookup_tables_age #(
      .DATA_W   (PROXY_DATA_W),
      .STAMP_AT (P_STAMP),
      .TWO_PORTS(0),
      .PINNED   (1),
      .PIN_AT   (P_PROV)
  ) u_proxy_age (
      .now        (now),
      .forget     (cfg_proxy_forget),
      .way_data   (proxy_way_data),
      .stash_data (proxy_stash_data),
      .way_fresh  (proxy_fresh),
      .way_keep   (proxy_keep),
      .way_age    (proxy_way_age),
      .stash_fresh(proxy_stash_fresh),
      .stash_keep (proxy_stash_keep),
      .stash_age  (proxy_stash_age)
  );

  // NODE TABLE
  wire                   node_init_done;
  wire                   node_hit;
  wire                   node_free;
  wire                   node_stash;
  wire [            1:0] node_way;
  wire [ NODE_ROW_W-1:0] node_row;
  wire [    STASH_W-1:0] node_index;
  wire [NODE_DATA_W-1:0] node_data;
  wire                   node_reuse;
  wire                   node_drop;
  reg                    node_wr_valid;
  reg  [NODE_DATA_W-1:0] node_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */  // only the proxy table is walked
  wire                   node_walk_valid;
  wire [           47:0] node_walk_mac;
  wire                   node_walk_done;
  wire                   node_walk_begin;
  wire [            1:0] node_walk_mark;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                    upd_node_hit_reg;
  reg                    upd_node_free_reg;
  reg                    upd_node_stash_reg;
  reg  [            1:0] upd_node_way_reg;
  reg  [ NODE_ROW_W-1:0] upd_node_row_reg;
  reg  [    STASH_W-1:0] upd_node_index_reg;
  reg  [NODE_DATA_W-1:0] upd_node_data_reg;
  reg                    upd_node_reuse_reg;

  crs_hash_table #(
      .ROWS   (`CRS_NODE_ROWS),
      .ROW_W  (NODE_ROW_W),
      .DATA_W (NODE_DATA_W),
      .STASH  (STASH),
      .STASH_W(STASH_W)
  ) u_node_table (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(node_init_done),
      .lk_valid(node_read1 || node_read2 || sup1_valid_reg || tbl1_node_read),
      .lk_mac(node_read2 ? lk2_sa : sup1_valid_reg ? sup1_mac_reg : lk1_header ? lk1_da : lk1_sa),
      .lk_direct(tbl1_node_read),
      .lk_row(tbl1_row[NODE_ROW_W-1:0]),
      .res_hit(node_hit),
      .res_free(node_free),
      .res_stash(node_stash),
      .res_way(node_way),
      .res_row(node_row),
      .res_index(node_index),
      .res_data(node_data),
      .res_reuse(node_reuse),
      .way_data(node_way_data),
      .way_fresh(node_fresh),
      .way_keep(node_keep),
      .stash_data(node_stash_data),
      .stash_fresh(node_stash_fresh),
      .stash_keep(node_stash_keep),
      .way_age(node_way_age),
      .stash_age(node_stash_age),
      .peek_stash(peek_stash),
      .peek_way(peek_way),
      .peek_index(peek_index),
      .peek_entry(node_peek),
      .wr_valid(node_wr_valid),
      .wr_stash(upd_node_stash_reg),
      .wr_way(upd_node_way_reg),
      .wr_row(upd_node_row_reg),
      .wr_index(upd_node_index_reg),
      .wr_live(1'b1),
      .wr_mac(sup3_valid_reg ? sup3_mac_reg : upd_sa),
      .wr_data(node_wr_data),
      .wr_room(node_room),
      .relocate_slot(relocate_slot),
      .sweep_hold(sweep_hold),
      .live_drop(node_drop),
      .walk_start(1'b0),
      .walk_valid(node_walk_valid),
      .walk_mac(node_walk_mac),
      .walk_ready(1'b0),
      .walk_done(node_walk_done),
      .walk_begin(node_walk_begin),
      .walk_mark(node_walk_mark)
  );

  // PROXY TABLE
  wire                    proxy_init_done;
  wire                    proxy_hit;
  wire                    proxy_free;
  wire                    proxy_stash;
  wire [             1:0] proxy_way;
  wire [ PROXY_ROW_W-1:0] proxy_row;
  wire [     STASH_W-1:0] proxy_index;
  wire [PROXY_DATA_W-1:0] proxy_data;
  wire                    proxy_reuse;
  wire                    proxy_drop;
  reg                     proxy_wr_valid;
  reg                     proxy_wr_live;
  reg                     proxy_wr_stash;
  reg  [             1:0] proxy_wr_way;
  reg  [ PROXY_ROW_W-1:0] proxy_wr_row;
  reg  [     STASH_W-1:0] proxy_wr_index;
  reg  [            47:0] proxy_wr_mac;
  reg  [PROXY_DATA_W-1:0] proxy_wr_data;
  wire                    proxy_walk_begin;
  wire [             1:0] proxy_walk_mark;
  reg                     upd_proxy_hit_reg;
  reg                     upd_proxy_free_reg;
  reg                     upd_proxy_stash_reg;
  reg  [             1:0] upd_proxy_way_reg;
  reg  [ PROXY_ROW_W-1:0] upd_proxy_row_reg;
  reg  [     STASH_W-1:0] upd_proxy_index_reg;
  reg  [PROXY_DATA_W-1:0] upd_proxy_data_reg;
  reg                     upd_proxy_reuse_reg;

  crs_hash_table #(
      .ROWS   (`CRS_PROXY_ROWS),
      .ROW_W  (PROXY_ROW_W),
      .DATA_W (PROXY_DATA_W),
      .STASH  (STASH),
      .STASH_W(STASH_W),
      .WALK   (1),
      .MARK_AT(P_MARK)
  ) u_proxy_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (proxy_init_done),
      .lk_valid     (proxy_read1 || proxy_read2 || tbl1_proxy_read),
      .lk_mac       (proxy_read2 ? lk2_da : lk1_sa),
      .lk_direct    (tbl1_proxy_read),
      .lk_row       (tbl1_row),
      .res_hit      (proxy_hit),
      .res_free     (proxy_free),
      .res_stash    (proxy_stash),
      .res_way      (proxy_way),
      .res_row      (proxy_row),
      .res_index    (proxy_index),
      .res_data     (proxy_data),
      .res_reuse    (proxy_reuse),
      .way_data     (proxy_way_data),
      .way_fresh    (proxy_fresh),
      .way_keep     (proxy_keep),
      .stash_data   (proxy_stash_data),
      .stash_fresh  (proxy_stash_fresh),
      .stash_keep   (proxy_stash_keep),
      .way_age      (proxy_way_age),
      .stash_age    (proxy_stash_age),
      .peek_stash   (peek_stash),
      .peek_way     (peek_way),
      .peek_index   (peek_index),
      .peek_entry   (proxy_peek),
      .wr_valid     (proxy_wr_valid),
      .wr_stash     (proxy_wr_stash),
      .wr_way       (proxy_wr_way),
      .wr_row       (proxy_wr_row),
      .wr_index     (proxy_wr_index),
      .wr_live      (proxy_wr_live),
      .wr_mac       (proxy_wr_mac),
      .wr_data      (proxy_wr_data),
      .wr_room      (proxy_room),
      .relocate_slot(relocate_slot),
      .sweep_hold   (sweep_hold),
      .live_drop    (proxy_drop),
      .walk_start   (sup_walk_start),
      .walk_valid   (sup_proxy_valid),
      .walk_mac     (sup_proxy_mac),
      .walk_ready   (sup_proxy_ready),
      .walk_done    (sup_walk_done),
      .walk_begin   (proxy_walk_begin),
      .walk_mark    (proxy_walk_mark)
  );

  assign init_done = node_init_done && proxy_init_done;

  // FIRST READ RESULTS
  always @(posedge clk) begin
    if (lk2_valid || sup2_valid_reg) begin
      upd_node_hit_reg <= node_hit;
      upd_node_free_reg <= node_free;
      upd_node_stash_reg <= node_stash;
      upd_node_way_reg <= node_way;
      upd_node_row_reg <= node_row;
      upd_node_index_reg <= node_index;
      upd_node_data_reg <= node_data;
      upd_node_reuse_reg <= node_reuse;
      upd_proxy_hit_reg <= proxy_hit;
      upd_proxy_free_reg <= proxy_free;
      upd_proxy_stash_reg <= proxy_stash;
      upd_proxy_way_reg <= proxy_way;
      upd_proxy_row_reg <= proxy_row;
      upd_proxy_index_reg <= proxy_index;
      upd_proxy_data_reg <= proxy_data;
      upd_proxy_reuse_reg <= proxy_reuse;
    end
  end

  // NODE LEARNING
  reg [NODE_LIVE_W-1:0] node_live_reg;

  wire node_learn = upd_valid && !upd_header && upd_ring && upd_hsr && upd_good
      && ring_learn[upd_port_b];
  wire node_touch = node_learn || sup3_valid_reg;
  wire node_insert = node_touch && !upd_node_hit_reg && upd_node_free_reg
      && (upd_node_reuse_reg || (node_live_reg < NODE_LIMIT));
  wire node_port_b = sup3_valid_reg ? sup3_port_b_reg : upd_port_b;
  wire node_count = !sup3_valid_reg;  // supervision leaves the frame counts alone

  always @(*) begin
    node_wr_valid = node_touch && (upd_node_hit_reg || node_insert);
    node_wr_data  = upd_node_hit_reg ? upd_node_data_reg : {NODE_DATA_W{1'b0}};
    if (node_port_b) begin
      node_wr_data[N_SEEN+1] = 1'b1;
      node_wr_data[N_STAMP+STAMP_W+:STAMP_W] = now;
      node_wr_data[N_COUNT+COUNT_W+:COUNT_W] = node_wr_data[N_COUNT+COUNT_W+:COUNT_W] + node_count;
    end else begin
      node_wr_data[N_SEEN] = 1'b1;
      node_wr_data[N_STAMP+:STAMP_W] = now;
      node_wr_data[N_COUNT+:COUNT_W] = node_wr_data[N_COUNT+:COUNT_W] + node_count;
    end
    if (sup3_valid_reg) begin
      node_wr_data[N_SUP] = 1'b1;
      node_wr_data[N_REDBOX_VALID] = sup3_redbox_valid_reg;
      node_wr_data[N_REDBOX+:48] = sup3_redbox_reg;
    end
  end

  // PROXY LEARNING
  reg [PROXY_LIVE_W-1:0] proxy_live_reg;
  reg pend_valid_reg;  // proxy inserted by the interlink frame in progress
  reg pend_stash_reg;
  reg [1:0] pend_way_reg;
  reg [PROXY_ROW_W-1:0] pend_row_reg;
  reg [STASH_W-1:0] pend_index_reg;
  reg [47:0] pend_mac_reg;
  reg [PROXY_DATA_W-1:0] pend_data_reg;
  reg pend_marked_reg;  // mark of the insert, cleared by a walk start
  reg [PROXY_DATA_W-1:0] pend_data;

  wire proxy_learn = upd_valid && upd_header && upd_inter && upd_redbox_on;
  wire             proxy_insert = proxy_learn && !upd_proxy_hit_reg && upd_proxy_free_reg
      && (upd_proxy_reuse_reg || (proxy_live_reg < PROXY_LIMIT));
  wire proxy_end = upd_valid && !upd_header && upd_inter && pend_valid_reg;
  wire [SEQ_W-1:0] proxy_seq = upd_proxy_hit_reg ? upd_proxy_data_reg[P_COUNTER+:SEQ_W] : own_seq;

  // A counter advances only for a frame that goes to the ring.
  wire proxy_to_ring = upd_ring_on && !upd_reboot && !upd_da_own && !proxy_hit && upd_cls_ring;

  always @(*) begin
    pend_data = pend_data_reg;
    pend_data[P_MARK+1] = pend_marked_reg;
  end

  always @(*) begin
    proxy_wr_valid = 1'b0;
    proxy_wr_live  = 1'b1;
    proxy_wr_stash = upd_proxy_stash_reg;
    proxy_wr_way   = upd_proxy_way_reg;
    proxy_wr_row   = upd_proxy_row_reg;
    proxy_wr_index = upd_proxy_index_reg;
    proxy_wr_mac   = upd_sa;
    proxy_wr_data  = upd_proxy_data_reg;
    if (proxy_learn && (upd_proxy_hit_reg || proxy_insert)) begin
      proxy_wr_valid                  = 1'b1;
      proxy_wr_data[P_COUNTER+:SEQ_W] = proxy_seq + {{(SEQ_W - 1) {1'b0}}, proxy_to_ring};
      proxy_wr_data[P_STAMP+:STAMP_W] = now;
      proxy_wr_data[P_PROV]           = !upd_proxy_hit_reg || upd_proxy_data_reg[P_PROV];
      if (proxy_insert) proxy_wr_data[P_MARK+:2] = proxy_walk_mark;
    end else if (proxy_end) begin
      // A good end confirms the new proxy, a bad end takes it out again.
      proxy_wr_valid        = 1'b1;
      proxy_wr_live         = upd_good;
      proxy_wr_stash        = pend_stash_reg;
      proxy_wr_way          = pend_way_reg;
      proxy_wr_row          = pend_row_reg;
      proxy_wr_index        = pend_index_reg;
      proxy_wr_mac          = pend_mac_reg;
      proxy_wr_data         = pend_data;
      proxy_wr_data[P_PROV] = 1'b0;
    end
  end

  wire pend_clk;

  crs_clock_gate u_pend_gate (
      .clk      (clk),
      .enable   (proxy_insert),
      .gated_clk(pend_clk)
  );

  always @(posedge pend_clk) begin
    pend_stash_reg <= proxy_wr_stash;
    pend_way_reg   <= proxy_wr_way;
    pend_row_reg   <= proxy_wr_row;
    pend_index_reg <= proxy_wr_index;
    pend_mac_reg   <= proxy_wr_mac;
    pend_data_reg  <= proxy_wr_data;
  end

  // The confirmation may come after the next walk has started, so the mark
  // of the insert must not outlive it.
  always @(posedge clk) begin
    if (!rst_n || proxy_walk_begin) pend_marked_reg <= 1'b0;
    else if (proxy_insert) pend_marked_reg <= proxy_wr_data[P_MARK+1];
  end

  // LIVE COUNTS
  always @(posedge clk) begin
    if (!rst_n) begin
      node_live_reg  <= {NODE_LIVE_W{1'b0}};
      proxy_live_reg <= {PROXY_LIVE_W{1'b0}};
      pend_valid_reg <= 1'b0;
      node_refused   <= 1'b0;
      proxy_refused  <= 1'b0;
    end else begin
      node_live_reg <= node_live_reg + {{(NODE_LIVE_W - 1) {1'b0}}, node_insert && !upd_node_reuse_reg}
          - {{(NODE_LIVE_W - 1) {1'b0}}, node_drop};
      proxy_live_reg <= proxy_live_reg
          + {{(PROXY_LIVE_W - 1) {1'b0}}, proxy_insert && !upd_proxy_reuse_reg}
          - {{(PROXY_LIVE_W - 1) {1'b0}}, (proxy_end && !upd_good) || proxy_drop};
      if (proxy_learn) pend_valid_reg <= proxy_insert;
      else if (proxy_end) pend_valid_reg <= 1'b0;
      node_refused  <= node_touch && !upd_node_hit_reg && !node_insert;
      proxy_refused <= proxy_learn && !upd_proxy_hit_reg && !proxy_insert;
    end
  end

  // RESULTS
  always @(posedge clk) begin
    if (upd_valid) begin
      res_da_node        <= upd_node_hit_reg;
      res_sa_node        <= upd_ring && node_hit;
      res_da_proxy       <= proxy_hit;
      res_sa_proxy       <= upd_proxy_hit_reg && !upd_proxy_data_reg[P_PROV];
      res_sa_provisional <= upd_proxy_hit_reg && upd_proxy_data_reg[P_PROV];
      res_learned        <= upd_proxy_hit_reg || proxy_insert;
      res_proxy_seq      <= proxy_seq;
    end
  end

endmodule
