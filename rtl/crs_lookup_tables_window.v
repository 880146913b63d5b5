// Table window reads of the node and proxy tables, and the window words of every table.
`include "crs_defs.vh"

module crs_lookup_tables_window (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`CRS_STAMP_W-1:0] now,

    input wire                       tbl_issue,  // table read granted
    input wire [     `CRS_TBL_W-1:0] tbl_table,
    input wire [`CRS_TBL_SLOT_W-1:0] tbl_slot,

    output wire                          node_read,   // direct read, one cycle after issue
    output wire                          proxy_read,
    output wire [  `CRS_PROXY_ROW_W-1:0] read_row,
    output wire                          peek_stash,  // slot taken in the read result cycle
    output wire [                   1:0] peek_way,
    output wire [                   2:0] peek_index,
    input  wire [ `CRS_NODE_DATA_W+48:0] node_peek,   // live bit, MAC, data
    input  wire [`CRS_PROXY_DATA_W+48:0] proxy_peek,

    input wire                    hist_read_valid,  // history slot read result
    input wire                    hist_read_live,
    input wire [            47:0] hist_read_mac,
    input wire [            15:0] hist_read_base,
    input wire [`CRS_STAMP_W-1:0] hist_read_age,
    input wire [           191:0] hist_read_maps,   // forward, interlink, host

    output reg                       tbl_rsp_valid,
    output reg [`CRS_TBL_DATA_W-1:0] tbl_rsp_data
);

  localparam STAMP_W = `CRS_STAMP_W;
  localparam COUNT_W = `CRS_NODE_COUNT_W;
  localparam NODE_ROW_W = `CRS_NODE_ROW_W;
  localparam PROXY_ROW_W = `CRS_PROXY_ROW_W;
  localparam NODE_DATA_W = `CRS_NODE_DATA_W;
  localparam PROXY_DATA_W = `CRS_PROXY_DATA_W;
  localparam NODE_ENTRY_W = 1 + 48 + NODE_DATA_W;
  localparam PROXY_ENTRY_W = 1 + 48 + PROXY_DATA_W;
  localparam STASH_W = 3;
  localparam N_COUNT = `CRS_N_COUNT;
  localparam N_STAMP = `CRS_N_STAMP;
  localparam N_SEEN = `CRS_N_SEEN;
  localparam N_SUP = `CRS_N_SUP;
  localparam N_REDBOX_VALID = `CRS_N_REDBOX_VALID;
  localparam N_REDBOX = `CRS_N_REDBOX;
  localparam P_COUNTER = `CRS_P_COUNTER;
  localparam P_STAMP = `CRS_P_STAMP;
  localparam P_PROV = `CRS_P_PROV;

  // TABLE READ PIPELINE
  // Slot s below four times the rows is row s mod rows of way s / rows, and
  // the eight slots after those are the stash. Anything past reads empty.
  localparam [`CRS_TBL_SLOT_W-1:0] NODE_STASH_SLOT = 4 * `CRS_NODE_ROWS;
  localparam [`CRS_TBL_SLOT_W-1:0] PROXY_STASH_SLOT = 4 * `CRS_PROXY_ROWS;

  reg                     tbl1_valid_reg;
  reg                     tbl2_valid_reg;
  reg                     tbl3_valid_reg;
  reg  [  `CRS_TBL_W-1:0] tbl1_table_reg;
  reg  [  `CRS_TBL_W-1:0] tbl2_table_reg;
  reg  [  `CRS_TBL_W-1:0] tbl3_table_reg;
  reg                     tbl1_empty_reg;
  reg                     tbl2_empty_reg;
  reg                     tbl1_stash_reg;
  reg                     tbl2_stash_reg;
  reg  [             1:0] tbl1_way_reg;
  reg  [             1:0] tbl2_way_reg;
  reg  [     STASH_W-1:0] tbl1_index_reg;
  reg  [     STASH_W-1:0] tbl2_index_reg;
  reg  [ PROXY_ROW_W-1:0] tbl1_row_reg;
  reg  [NODE_ENTRY_W-1:0] tbl3_entry_reg;
  reg                     tbl_node_way;
  reg                     tbl_proxy_way;
  reg                     tbl_stash;
  reg  [             1:0] tbl_way;

  wire                    tbl_node = tbl_table == `CRS_TBL_NODE;
  wire                    tbl_proxy = tbl_table == `CRS_TBL_PROXY;

  always @(*) begin
    tbl_node_way = tbl_slot < NODE_STASH_SLOT;
    tbl_proxy_way = tbl_slot < PROXY_STASH_SLOT;
    tbl_stash     = tbl_node ? (tbl_slot[`CRS_TBL_SLOT_W-1:3] == NODE_STASH_SLOT[`CRS_TBL_SLOT_W-1:3]) :
        (tbl_slot[`CRS_TBL_SLOT_W-1:3] == PROXY_STASH_SLOT[`CRS_TBL_SLOT_W-1:3]);
    tbl_way = tbl_node ? tbl_slot[NODE_ROW_W+:2] : tbl_slot[PROXY_ROW_W+:2];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl1_valid_reg <= 1'b0;
      tbl2_valid_reg <= 1'b0;
      tbl3_valid_reg <= 1'b0;
    end else begin
      tbl1_valid_reg <= tbl_issue && (tbl_node || tbl_proxy);
      tbl2_valid_reg <= tbl1_valid_reg;
      tbl3_valid_reg <= tbl2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tbl_issue) begin
      tbl1_table_reg <= tbl_table;
      tbl1_empty_reg <= !tbl_stash && !(tbl_node ? tbl_node_way : tbl_proxy_way);
      tbl1_stash_reg <= tbl_stash;
      tbl1_way_reg   <= tbl_way;
      tbl1_index_reg <= tbl_slot[STASH_W-1:0];
      tbl1_row_reg   <= tbl_node ? {1'b0, tbl_slot[NODE_ROW_W-1:0]} : tbl_slot[PROXY_ROW_W-1:0];
    end
    if (tbl1_valid_reg) begin
      tbl2_table_reg <= tbl1_table_reg;
      tbl2_empty_reg <= tbl1_empty_reg;
      tbl2_stash_reg <= tbl1_stash_reg;
      tbl2_way_reg   <= tbl1_way_reg;
      tbl2_index_reg <= tbl1_index_reg;
    end
  end

  // A stash slot reads the ways too, because the table shows a slot only in
  // the result cycle of a direct read.
  assign node_read  = tbl1_valid_reg && (tbl1_table_reg == `CRS_TBL_NODE) && !tbl1_empty_reg;
  assign proxy_read = tbl1_valid_reg && (tbl1_table_reg == `CRS_TBL_PROXY) && !tbl1_empty_reg;
  assign read_row   = tbl1_row_reg;
  assign peek_stash = tbl2_stash_reg;
  assign peek_way   = tbl2_way_reg;
  assign peek_index = tbl2_index_reg;

  // TABLE WINDOW
  // The slot is taken in the result cycle of its read, where the write buffer
  // and the stash already hold every op issued before it, and formatted one
  // cycle later. A history read arrives on its own timing, never together
  // with a node or proxy read, because one read is in flight at a time.
  wire tbl3_clk;
  wire window_clk;
  wire window_load = hist_read_valid || tbl3_valid_reg;

  crs_clock_gate u_tbl3_gate (
      .clk      (clk),
      .enable   (tbl2_valid_reg),
      .gated_clk(tbl3_clk)
  );

  crs_clock_gate u_window_gate (
      .clk      (clk),
      .enable   (window_load),
      .gated_clk(window_clk)
  );

  always @(posedge tbl3_clk) begin
    tbl3_table_reg <= tbl2_table_reg;
    if (tbl2_empty_reg) tbl3_entry_reg <= {NODE_ENTRY_W{1'b0}};
    else if (tbl2_table_reg == `CRS_TBL_NODE) tbl3_entry_reg <= node_peek;
    else tbl3_entry_reg <= {{(NODE_ENTRY_W - PROXY_ENTRY_W) {1'b0}}, proxy_peek};
  end

  wire [NODE_DATA_W-1:0] node_view = tbl3_entry_reg[NODE_DATA_W-1:0];
  wire [PROXY_DATA_W-1:0] proxy_view = tbl3_entry_reg[PROXY_DATA_W-1:0];
  wire [47:0] node_view_mac = tbl3_entry_reg[NODE_DATA_W+:48];
  wire [47:0] proxy_view_mac = tbl3_entry_reg[PROXY_DATA_W+:48];
  wire node_view_live = tbl3_entry_reg[NODE_ENTRY_W-1];
  wire proxy_view_live = tbl3_entry_reg[PROXY_ENTRY_W-1];
  reg [31:0] word[0:`CRS_TBL_WORDS-1];
  integer word_index;

  always @(*) begin
    for (word_index = 0; word_index < `CRS_TBL_WORDS; word_index = word_index + 1) begin
      word[word_index] = 32'd0;
    end
    if (hist_read_valid) begin
      if (hist_read_live) begin
        word[0] = 32'd1;
        word[1] = hist_read_mac[31:0];
        word[2] = {16'd0, hist_read_mac[47:32]};
        word[3] = {hist_read_age, hist_read_base};
        for (word_index = 0; word_index < 6; word_index = word_index + 1) begin
          word[4+word_index] = hist_read_maps[32*word_index+:32];
        end
      end
    end else if (tbl3_table_reg == `CRS_TBL_NODE) begin
      if (node_view_live) begin
        word[0] = {
          27'd0,
          node_view[N_REDBOX_VALID],
          node_view[N_SEEN+1],
          node_view[N_SEEN],
          node_view[N_SUP],
          1'b1
        };
        word[1] = node_view_mac[31:0];
        word[2] = {16'd0, node_view_mac[47:32]};
        word[3] = {now - node_view[N_STAMP+STAMP_W+:STAMP_W], now - node_view[N_STAMP+:STAMP_W]};
        word[4] = node_view[N_COUNT+:2*COUNT_W];
        word[5] = node_view[N_REDBOX+:32];
        word[6] = {16'd0, node_view[N_REDBOX+32+:16]};
      end
    end else if (proxy_view_live) begin
      word[0] = {30'd0, proxy_view[P_PROV], 1'b1};
      word[1] = proxy_view_mac[31:0];
      word[2] = {16'd0, proxy_view_mac[47:32]};
      word[3] = {16'd0, now - proxy_view[P_STAMP+:STAMP_W]};
      word[4] = {16'd0, proxy_view[P_COUNTER+:16]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) tbl_rsp_valid <= 1'b0;
    else tbl_rsp_valid <= window_load;
  end

  always @(posedge window_clk) begin : b_window
    integer k;
    for (k = 0; k < `CRS_TBL_WORDS; k = k + 1) begin
      tbl_rsp_data[32*k+:32] <= word[k];
    end
  end

endmodule
