// Unit testbench of the lookup engine's supervision ops, table reads and proxy walk.
`include "crs_defs.vh"

module crs_lookup_tb;

  import crs_rng_pkg::*;

  // The driver updates its own state with blocking assignments on purpose.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int NPORTS = `CRS_NPORTS;
  localparam int OP_W = `CRS_OP_W;
  localparam int WORDS = `CRS_TBL_WORDS;
  localparam longint READ_LIMIT = 200;  // cycles from request to answer
  localparam longint INIT_LIMIT = 400;
  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam logic [47:0] OWN_MAC = 48'h02_00_00_00_00_99;
  localparam logic [47:0] GROUP_MAC = 48'h01_15_4E_00_01_00;
  localparam logic [47:0] FAR_MAC = 48'h02_00_00_00_77_01;  // unicast, never learned

  // DUT SIGNALS
  logic                                clk;
  logic                                rst_n;
  logic                                tick;
  logic                                ring_on;
  logic                                redbox_on;
  logic [      `CRS_STAMP_W-1:0]       proxy_forget;
  logic [             NPORTS-1:0]      op_valid;
  wire  [             NPORTS-1:0]      op_ready;
  logic [        NPORTS*OP_W-1:0]      op_data;
  wire  [             NPORTS-1:0]      dec_valid;
  wire  [         `CRS_DEC_W-1:0]      dec_data;
  wire                                 init_done;
  wire                                 reboot_active;
  wire  [NPORTS*`CRS_LEV_W-1:0]        ev_port;
  wire  [         `CRS_GEV_W-1:0]      ev_global;
  wire  [  `CRS_STASH_FILL_W-1:0]      hist_stash_fill;
  logic                                sup_op_valid;
  wire                                 sup_op_ready;
  logic [         `CRS_SUP_W-1:0]      sup_op_data;
  logic                                tbl_req_valid;
  wire                                 tbl_req_ready;
  logic [         `CRS_TBL_W-1:0]      tbl_req_table;
  logic [    `CRS_TBL_SLOT_W-1:0]      tbl_req_slot;
  wire                                 tbl_rsp_valid;
  wire  [    `CRS_TBL_DATA_W-1:0]      tbl_rsp_data;
  logic                                sup_walk_start;
  wire                                 sup_proxy_valid;
  wire  [                   47:0]      sup_proxy_mac;
  logic                                sup_proxy_ready;
  wire                                 sup_walk_done;

  crs_lookup u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .cfg_own_mac     (OWN_MAC),
      .cfg_ring_on     (ring_on),
      .cfg_redbox_on   (redbox_on),
      .cfg_net_id      (3'd0),
      .cfg_node_forget (16'd30000),
      .cfg_proxy_forget(proxy_forget),
      .cfg_hist_forget (16'd30000),
      .cfg_reboot      (16'd0),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_data         (op_data),
      .dec_valid       (dec_valid),
      .dec_data        (dec_data),
      .init_done       (init_done),
      .reboot_active   (reboot_active),
      .ev_port         (ev_port),
      .ev_global       (ev_global),
      .hist_stash_fill (hist_stash_fill),
      .cfg_default_action(`CRS_RST_DEFAULT_ACTION),
      .rule_wr_valid   (1'b0),
      .rule_wr_index   ('0),
      .rule_wr_value   ('0),
      .rule_wr_mask    ('0),
      .rule_wr_action  ('0),
      .rule_rd_index   ('0),
      .rule_rd_value   (),
      .rule_rd_mask    (),
      .rule_rd_action  (),
      .pol_wr_valid    (1'b0),
      .pol_wr_index    ('0),
      .pol_wr_sigma    ('0),
      .pol_wr_rho      ('0),
      .pol_wr_peak     ('0),
      .pol_rd_index    ('0),
      .pol_rd_sigma    (),
      .pol_rd_rho      (),
      .pol_rd_peak     (),
      .pol_rd_level_c  (),
      .pol_rd_level_p  (),
      .rule_hit_valid  (),
      .rule_hit_index  (),
      .rule_hit_policed(),
      .rule_bytes_valid(),
      .rule_bytes_index(),
      .rule_bytes_len  (),
      .ev_cls_drop     (),
      .sup_op_valid    (sup_op_valid),
      .sup_op_ready    (sup_op_ready),
      .sup_op_data     (sup_op_data),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req_table   (tbl_req_table),
      .tbl_req_slot    (tbl_req_slot),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp_data    (tbl_rsp_data),
      .sup_walk_start  (sup_walk_start),
      .sup_proxy_valid (sup_proxy_valid),
      .sup_proxy_mac   (sup_proxy_mac),
      .sup_proxy_ready (sup_proxy_ready),
      .sup_walk_done   (sup_walk_done)
  );

  // CLOCK AND BOOKKEEPING
  string test_name;
  int seed;
  crs_rng receiver_rng = seeded_stream(0);  // walk receiver, which runs as long as the walk does
  bit failed;
  longint cycle;
  int sup_rx_count;
  int node_refused_count;
  int proxy_refused_count;
  int walk_done_count;
  logic [NPORTS-1:0] last_mask[NPORTS];
  bit got_decision[NPORTS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(string reason);
    if (!failed) $display("TEST FAILED %s at cycle %0d: %s", test_name, cycle, reason);
    failed = 1'b1;
    $finish;
  endtask

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
    if (rst_n) begin
      if (ev_global[`CRS_EV_SUP_RX]) sup_rx_count++;
      if (ev_global[`CRS_EV_NODE_REFUSED]) node_refused_count++;
      if (ev_global[`CRS_EV_PROXY_REFUSED]) proxy_refused_count++;
      if (ev_global[`CRS_EV_SUP_TX]) fail("SUP_TX raised by the lookup");
      if (sup_walk_done) walk_done_count++;
      for (int p = 0; p < NPORTS; p++) begin
        if (dec_valid[p]) begin
          last_mask[p] = dec_data[`CRS_DEC_MASK];
          got_decision[p] = 1'b1;
        end
      end
    end
  end

  // TABLE HASH
  // Row bit b of way w is the parity of the MAC under a mask drawn by a splitmix64 step.
  function automatic int row_of(logic [47:0] mac, int way, int row_bits);
    longint unsigned x;
    int row;
    row = 0;
    for (int b = 0; b < row_bits; b++) begin
      x = 64'd72 + 64'h9E3779B97F4A7C15 * (longint'(64 * way) + longint'(b) + 64'd1);
      x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
      x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
      x = x ^ (x >> 31);
      if (^(mac & x[47:0])) row = row | (1 << b);
    end
    return row;
  endfunction


  // Every row bit is linear in the MAC, so MACs that differ from a base by a vector of the kernel
  // of all four ways' masks share its four candidate rows. Only the low 40 bits are varied, which
  // keeps the first byte and with it a unicast address.
  function automatic logic [47:0] row_mask(int way, int b);
    longint unsigned x;
    x = 64'd72 + 64'h9E3779B97F4A7C15 * (longint'(64 * way) + longint'(b) + 64'd1);
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    x = x ^ (x >> 31);
    return x[47:0];
  endfunction

  function automatic void row_kernel(int row_bits, ref logic [47:0] basis[$]);
    logic [39:0] rows[$];
    int pivot[$];
    int r;
    logic [39:0] t;
    logic [47:0] v;
    bit is_pivot[40];
    for (int w = 0; w < 4; w++) begin
      for (int b = 0; b < row_bits; b++) begin
        v = row_mask(w, b);
        rows.push_back(v[39:0]);
      end
    end
    r = 0;
    for (int col = 0; col < 40; col++) begin
      int found = -1;
      for (int i = r; i < rows.size(); i++) if (rows[i][col] && found < 0) found = i;
      if (found < 0) continue;
      t = rows[found];
      rows[found] = rows[r];
      rows[r] = t;
      for (int j = 0; j < rows.size(); j++) if (j != r && rows[j][col]) rows[j] ^= rows[r];
      pivot.push_back(col);
      is_pivot[col] = 1'b1;
      r++;
    end
    basis.delete();
    for (int f = 0; f < 40; f++) begin
      if (is_pivot[f]) continue;
      v = 48'd1 << f;
      for (int k = 0; k < pivot.size(); k++) if (rows[k][f]) v[pivot[k]] = 1'b1;
      basis.push_back(v);
    end
  endfunction

  function automatic logic [47:0] kernel_mac(logic [47:0] base, logic [47:0] basis[$], int index);
    logic [47:0] mac = base;
    for (int k = 0; k < basis.size(); k++) if (index[k % 32] && k < 32) mac ^= basis[k];
    return mac;
  endfunction

  // OPS
  function automatic logic [OP_W-1:0] make_op(bit eof, logic [47:0] da, logic [47:0] sa,
                                              logic [15:0] seq, logic [15:0] etype, bit hsr,
                                              logic [1:0] status = `CRS_ST_GOOD);
    logic [OP_W-1:0] op;
    op = '0;
    op[`CRS_OP_KIND] = eof ? `CRS_OPK_EOF : `CRS_OPK_HEADER;
    op[`CRS_OP_DA] = da;
    op[`CRS_OP_SA] = sa;
    op[`CRS_OP_SEQ] = seq;
    op[`CRS_OP_ETYPE] = etype;
    op[`CRS_OP_HSR] = hsr;
    op[`CRS_OP_SUP] = hsr && (etype == `CRS_ETYPE_SUP);
    op[`CRS_OP_MCAST] = da[40];
    op[`CRS_OP_BCAST] = &da;
    op[`CRS_OP_STATUS] = status;
    op[`CRS_OP_LEN] = 12'd64;
    return op;
  endfunction

  task automatic send_op(int port, logic [OP_W-1:0] op);
    @(negedge clk);
    op_valid[port] = 1'b1;
    op_data[port*OP_W+:OP_W] = op;
    forever begin
      #1;
      if (op_ready[port]) break;
      @(negedge clk);
    end
    @(negedge clk);
    op_valid[port] = 1'b0;
  endtask

  task automatic frame(int port, logic [47:0] da, logic [47:0] sa, logic [15:0] seq,
                       logic [15:0] etype, bit hsr, logic [1:0] status = `CRS_ST_GOOD);
    got_decision[port] = 1'b0;
    send_op(port, make_op(0, da, sa, seq, etype, hsr));
    repeat (`CRS_LK_DEC_AT + 2) @(negedge clk);
    if (!got_decision[port]) fail($sformatf("no decision on port %0d", port));
    send_op(port, make_op(1, da, sa, seq, etype, hsr, status));
  endtask

  task automatic sup_op(int port, logic [47:0] node, logic [47:0] redbox, bit redbox_valid);
    @(negedge clk);
    sup_op_valid = 1'b1;
    sup_op_data = '0;
    sup_op_data[`CRS_SUP_PORT] = port[0];
    sup_op_data[`CRS_SUP_NODE] = node;
    sup_op_data[`CRS_SUP_REDBOX] = redbox;
    sup_op_data[`CRS_SUP_REDBOX_VALID] = redbox_valid;
    forever begin
      #1;
      if (sup_op_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    sup_op_valid = 1'b0;
    sup_op_data  = {`CRS_SUP_W{1'bx}};
  endtask

  // TABLE READS
  task automatic read_slot(logic [`CRS_TBL_W-1:0] table_id, int slot, output logic [31:0] words[WORDS]);
    longint start;
    @(negedge clk);
    start = cycle;
    tbl_req_valid = 1'b1;
    tbl_req_table = table_id;
    tbl_req_slot  = slot[`CRS_TBL_SLOT_W-1:0];
    forever begin
      #1;
      if (tbl_req_ready) break;
      @(negedge clk);
      if (cycle - start > READ_LIMIT) fail("table read not accepted");
    end
    @(negedge clk);
    tbl_req_valid = 1'b0;
    while (!tbl_rsp_valid) begin
      @(negedge clk);
      if (cycle - start > READ_LIMIT)
        fail($sformatf("table %0d slot %0d not answered in %0d cycles", table_id, slot, READ_LIMIT));
    end
    for (int k = 0; k < WORDS; k++) words[k] = tbl_rsp_data[32*k+:32];
  endtask

  task automatic expect_slot(logic [`CRS_TBL_W-1:0] table_id, int slot, logic [31:0] want[WORDS], string what);
    logic [31:0] got[WORDS];
    read_slot(table_id, slot, got);
    for (int k = 0; k < WORDS; k++) begin
      if (got[k] !== want[k])
        fail($sformatf("%s: table %0d slot %0d word %0d is %08x, expected %08x", what, table_id,
                       slot, k, got[k], want[k]));
    end
  endtask

  function automatic void clear_words(output logic [31:0] words[WORDS]);
    for (int k = 0; k < WORDS; k++) words[k] = '0;
  endfunction

  // TESTS
  task automatic test_sup_learn();
    logic [31:0] want[WORDS];
    logic [47:0] node = 48'h02_00_00_00_01_00;
    logic [47:0] redbox = 48'h02_00_00_00_AB_CD;
    int slot;
    int refused_before;

    slot = row_of(node, 0, `CRS_NODE_ROW_W);

    // learned from supervision on A, with a RedBox MAC
    sup_op(0, node, redbox, 1'b1);
    repeat (8) @(negedge clk);
    clear_words(want);
    want[0] = 32'h17;
    want[1] = node[31:0];
    want[2] = {16'd0, node[47:32]};
    want[3] = 32'd0;
    want[5] = redbox[31:0];
    want[6] = {16'd0, redbox[47:32]};
    expect_slot(`CRS_TBL_NODE, slot, want, "supervision on A");

    // refreshed on B without TLV 30, so the RedBox MAC clears
    sup_op(1, node, redbox, 1'b0);
    repeat (8) @(negedge clk);
    want[0] = 32'h0F;
    want[5] = 32'd0;
    want[6] = 32'd0;
    expect_slot(`CRS_TBL_NODE, slot, want, "supervision on B");

    // a good data frame on A counts, and the node stays learned from supervision
    frame(0, FAR_MAC, node, 16'd5, 16'h0800, 1'b1);
    repeat (8) @(negedge clk);
    want[4] = 32'd1;
    expect_slot(`CRS_TBL_NODE, slot, want, "data frame on A");

    if (sup_rx_count != 2) fail($sformatf("%0d SUP_RX events for 2 ops", sup_rx_count));

    // stash and slots past the end read empty
    clear_words(want);
    expect_slot(`CRS_TBL_NODE, 4 * `CRS_NODE_ROWS, want, "empty node stash");
    expect_slot(`CRS_TBL_NODE, 4 * `CRS_NODE_ROWS + 8, want, "past the node table");
    expect_slot(`CRS_TBL_NODE, slot ^ 1, want, "other row");

    // The last MAC byte reaches every row, so 256 nodes differing in it fit in the ways and the
    // next new node is refused for the entry count alone.
    for (int n = 1; n < 256; n++) sup_op(n % 2, {node[47:8], n[7:0]}, 48'd0, 1'b0);
    repeat (8) @(negedge clk);
    if (node_refused_count != 0) fail($sformatf("%0d nodes refused below 256", node_refused_count));
    refused_before = node_refused_count;
    sup_op(0, 48'h02_00_00_00_02_00, 48'd0, 1'b0);
    repeat (8) @(negedge clk);
    if (node_refused_count != refused_before + 1) fail("node 257 not refused");
    sup_op(1, node, 48'd0, 1'b0);
    repeat (8) @(negedge clk);
    if (node_refused_count != refused_before + 1) fail("refresh of a known node refused");
    if (sup_rx_count != 259) fail($sformatf("%0d SUP_RX events for 259 ops", sup_rx_count));
  endtask

  task automatic test_table_read();
    logic [31:0] want[WORDS];
    logic [47:0] proxy = 48'h02_00_00_10_00_01;
    logic [47:0] second = 48'h02_00_00_10_00_02;
    logic [47:0] source = 48'h02_00_00_20_00_01;
    int proxy_slot;
    int second_slot;
    int hist_slot;

    proxy_slot = row_of(proxy, 0, `CRS_PROXY_ROW_W);
    second_slot = row_of(second, 0, `CRS_PROXY_ROW_W);
    hist_slot = row_of(source, 0, `CRS_HIST_ROW_W);

    // confirmed proxy, its counter taken once for the ring
    frame(2, FAR_MAC, proxy, 16'd0, 16'h0800, 1'b0);
    repeat (8) @(negedge clk);
    clear_words(want);
    want[0] = 32'h1;
    want[1] = proxy[31:0];
    want[2] = {16'd0, proxy[47:32]};
    want[4] = 32'd1;
    expect_slot(`CRS_TBL_PROXY, proxy_slot, want, "confirmed proxy");

    // provisional until its frame ends, removed by a bad end
    send_op(2, make_op(0, FAR_MAC, second, 16'd0, 16'h0800, 1'b0));
    repeat (8) @(negedge clk);
    clear_words(want);
    want[0] = 32'h3;
    want[1] = second[31:0];
    want[2] = {16'd0, second[47:32]};
    want[4] = 32'd1;  // starts from this node's counter, which is still 0
    if (second_slot == proxy_slot) fail("test proxies share their first row");
    expect_slot(`CRS_TBL_PROXY, second_slot, want, "provisional proxy");
    send_op(2, make_op(1, FAR_MAC, second, 16'd0, 16'h0800, 1'b0, `CRS_ST_BAD_FCS));
    repeat (8) @(negedge clk);
    clear_words(want);
    expect_slot(`CRS_TBL_PROXY, second_slot, want, "proxy removed by a bad end");
    expect_slot(`CRS_TBL_PROXY, 4 * `CRS_PROXY_ROWS + 3, want, "empty proxy stash");

    // a new ring source gets a window with its sequence at bit 63 in every direction taken
    frame(0, GROUP_MAC, source, 16'd100, 16'h0800, 1'b1);
    repeat (12) @(negedge clk);
    clear_words(want);
    want[0] = 32'h1;
    want[1] = source[31:0];
    want[2] = {16'd0, source[47:32]};
    want[3] = {16'd0, 16'd100 - 16'd63};
    want[5] = 32'h8000_0000;
    want[7] = 32'h8000_0000;
    want[9] = 32'h8000_0000;
    expect_slot(`CRS_TBL_HISTORY, hist_slot, want, "history entry");
    clear_words(want);
    expect_slot(`CRS_TBL_HISTORY, 4 * `CRS_HIST_ROWS, want, "empty history stash");
    expect_slot(`CRS_TBL_HISTORY, 2047, want, "past the history table");
  endtask

  task automatic test_host_sup();
    frame(3, GROUP_MAC, OWN_MAC, 16'd0, `CRS_ETYPE_SUP, 1'b0);
    if (last_mask[3] != 4'b0011)
      fail($sformatf("host supervision frame went to %04b, expected A and B", last_mask[3]));
    frame(3, GROUP_MAC, OWN_MAC, 16'd0, 16'h0800, 1'b0);
    if (last_mask[3] != 4'b0111)
      fail($sformatf("host multicast frame went to %04b, expected A, B and interlink",
                     last_mask[3]));
  endtask

  // Proxies are learned and confirmed, one is left provisional, and a walk runs under ring traffic
  // with a stalling receiver. Every confirmed proxy must come out exactly once.
  task automatic test_proxy_walk();
    localparam int PROXIES = 40;
    bit want[logic [47:0]];
    int seen[logic [47:0]];
    logic [47:0] mac;
    logic [47:0] open_mac = 48'h02_00_00_30_FF_FF;
    bit traffic;
    int handed;

    for (int n = 0; n < PROXIES; n++) begin
      mac = 48'h02_00_00_30_00_00 | (48'(n) * 48'h0101);
      want[mac] = 1'b1;
      frame(2, FAR_MAC, mac, 16'd0, 16'h0800, 1'b0);
    end
    send_op(2, make_op(0, FAR_MAC, open_mac, 16'd0, 16'h0800, 1'b0));
    repeat (8) @(negedge clk);

    traffic = 1'b1;
    fork
      begin
        int seq = 0;
        while (traffic) begin
          frame(seq % 2, GROUP_MAC, 48'h02_00_00_40_00_00 | 48'(seq % 7), 16'(seq), 16'h0800,
                1'b1);
          seq++;
        end
      end
      begin
        @(negedge clk);
        sup_walk_start = 1'b1;
        @(negedge clk);
        sup_walk_start = 1'b0;
        repeat (40) @(negedge clk);
        sup_walk_start = 1'b1;  // ignored while the walk runs
        @(negedge clk);
        sup_walk_start = 1'b0;
        handed = 0;
        while (walk_done_count == 0) begin
          sup_proxy_ready = (receiver_rng.range(0, 3) == 0);
          #1;
          if (sup_proxy_valid && sup_proxy_ready) begin
            seen[sup_proxy_mac]++;
            handed++;
          end
          @(negedge clk);
          if (handed > 2 * PROXIES) fail("walk hands over too many proxies");
        end
        sup_proxy_ready = 1'b0;
        traffic = 1'b0;
      end
    join
    repeat (100) @(negedge clk);
    if (walk_done_count != 1) fail($sformatf("%0d walk ends for one walk", walk_done_count));
    foreach (seen[m]) begin
      if (!want.exists(m)) fail($sformatf("walk handed over %012x, not a confirmed proxy", m));
      if (seen[m] != 1) fail($sformatf("walk handed over %012x %0d times", m, seen[m]));
    end
    foreach (want[m]) if (!seen.exists(m)) fail($sformatf("walk missed proxy %012x", m));
    send_op(2, make_op(1, FAR_MAC, open_mac, 16'd0, 16'h0800, 1'b0));
  endtask

  // A proxy handed over early in a walk ages out, another MAC takes its way 0 slot, and the proxy
  // is learned again into way 1, in a row the walk has not reached yet. The walk holds at a second
  // proxy meanwhile. The first proxy must not be handed over twice in one walk.
  task automatic test_walk_relearn();
    localparam int ROW_BITS = `CRS_PROXY_ROW_W;
    logic [47:0] early;
    logic [47:0] held;
    logic [47:0] taker;
    logic [47:0] mac;
    int seen[logic [47:0]];
    bit early_seen;

    early = '0;
    held  = '0;
    taker = '0;
    while (early == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) < 8 && row_of(mac, 1, ROW_BITS) > 200) early = mac;
    end
    while (held == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) >= row_of(early, 0, ROW_BITS) + 8 &&
          row_of(mac, 0, ROW_BITS) < 100)
        held = mac;
    end
    while (taker == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (mac != early && row_of(mac, 0, ROW_BITS) == row_of(early, 0, ROW_BITS)) taker = mac;
    end

    frame(2, FAR_MAC, early, 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, held, 16'd0, 16'h0800, 1'b0);
    repeat (20) @(negedge clk);

    // walk until the second proxy is offered
    @(negedge clk);
    sup_walk_start = 1'b1;
    @(negedge clk);
    sup_walk_start = 1'b0;
    early_seen = 1'b0;
    forever begin
      sup_proxy_ready = !early_seen;
      #1;
      if (sup_proxy_valid && sup_proxy_ready) begin
        seen[sup_proxy_mac]++;
        if (sup_proxy_mac == early) early_seen = 1'b1;
      end
      if (sup_proxy_valid && !sup_proxy_ready && sup_proxy_mac == held) break;
      @(negedge clk);
      if (walk_done_count != 0) fail("walk ended before the second proxy");
    end
    if (!early_seen) fail("first proxy not handed over before the second");

    // age both, then the taker and the first proxy again
    proxy_forget = 16'd2;
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      tick = 1'b1;
      @(negedge clk);
      tick = 1'b0;
      repeat (20) @(negedge clk);
    end
    repeat (200) @(negedge clk);
    frame(2, FAR_MAC, taker, 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, early, 16'd0, 16'h0800, 1'b0);
    repeat (20) @(negedge clk);

    while (walk_done_count == 0) begin
      sup_proxy_ready = 1'(receiver_rng.next());
      #1;
      if (sup_proxy_valid && sup_proxy_ready) seen[sup_proxy_mac]++;
      @(negedge clk);
    end
    sup_proxy_ready = 1'b0;
    proxy_forget = 16'd30000;
    foreach (seen[m]) begin
      if (m != early && m != held && m != taker)
        fail($sformatf("walk handed over %012x, never a proxy", m));
      if (seen[m] != 1) fail($sformatf("walk handed over %012x %0d times", m, seen[m]));
    end
    if (!seen.exists(held)) fail("walk missed the proxy it held at");
    $display("first proxy %012x, held %012x, taker %012x, taker handed %0d times", early, held,
             taker, seen.exists(taker) ? seen[taker] : 0);
  endtask

  // WALK HELPERS
  task automatic start_walk();
    @(negedge clk);
    sup_walk_start = 1'b1;
    @(negedge clk);
    sup_walk_start = 1'b0;
  endtask

  // Takes proxies with a random receiver until the walk that is running ends.
  task automatic finish_walk(int done_before, ref int seen[logic [47:0]]);
    longint start = cycle;
    while (walk_done_count == done_before) begin
      sup_proxy_ready = 1'(receiver_rng.next());
      #1;
      if (sup_proxy_valid && sup_proxy_ready) seen[sup_proxy_mac]++;
      @(negedge clk);
      if (cycle - start > 20000) fail("walk does not end");
    end
    sup_proxy_ready = 1'b0;
  endtask

  task automatic expect_walk(string what, int seen[logic [47:0]], logic [47:0] want[$]);
    bit wanted[logic [47:0]];
    foreach (want[i]) begin
      wanted[want[i]] = 1'b1;
      if (!seen.exists(want[i])) fail($sformatf("%s: proxy %012x not handed over", what, want[i]));
    end
    foreach (seen[m]) begin
      if (!wanted.exists(m)) fail($sformatf("%s: %012x handed over, not a confirmed proxy", what, m));
      if (seen[m] != 1) fail($sformatf("%s: %012x handed over %0d times", what, m, seen[m]));
    end
  endtask

  // A proxy learned during a walk is marked with the walk's parity, which comes round again two
  // walks later. Three proxies are handed over early in the first walk, age out and are learned
  // again: one into a way row the walk has not reached, one into the stash behind four members of
  // its set, and a third proxy's frame starts in the first walk and ends in the third. From the
  // second walk on, five walks must each hand over every confirmed proxy exactly once.
  task automatic test_walk_marks();
    localparam int ROW_BITS = `CRS_PROXY_ROW_W;
    localparam int STASH_SLOT = 4 * `CRS_PROXY_ROWS;
    logic [47:0] basis[$];
    logic [47:0] set[$];
    logic [47:0] stable[$];
    logic [47:0] mac;
    logic [47:0] early;
    logic [47:0] base;
    logic [47:0] held;
    logic [47:0] taker;
    logic [47:0] late;
    logic [31:0] words[WORDS];
    int seen[logic [47:0]];
    int done_before;
    bit in_stash;
    bit stop;

    row_kernel(ROW_BITS, basis);
    if (basis.size() < 4) fail("proxy hash kernel too small");
    base = '0;
    while (base == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) < 16) base = mac;
    end
    for (int n = 1; n <= 4; n++) set.push_back(kernel_mac(base, basis, n));
    early = '0;
    while (early == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) < 16 && row_of(mac, 0, ROW_BITS) != row_of(base, 0, ROW_BITS) &&
          row_of(mac, 1, ROW_BITS) > 200 && row_of(mac, 1, ROW_BITS) != row_of(base, 1, ROW_BITS))
        early = mac;
    end
    taker = '0;
    while (taker == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (mac != early && row_of(mac, 0, ROW_BITS) == row_of(early, 0, ROW_BITS)) taker = mac;
    end
    held = '0;
    while (held == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) >= 24 && row_of(mac, 0, ROW_BITS) < 100) held = mac;
    end
    late = '0;
    while (late == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) > 200 && row_of(mac, 0, ROW_BITS) != row_of(base, 0, ROW_BITS))
        late = mac;
    end

    frame(2, FAR_MAC, early, 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, base, 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, held, 16'd0, 16'h0800, 1'b0);
    repeat (20) @(negedge clk);

    // first walk, held at the third proxy
    done_before = walk_done_count;
    start_walk();
    stop = 1'b0;
    while (!stop) begin
      sup_proxy_ready = 1'b1;
      #1;
      if (sup_proxy_valid && sup_proxy_mac == held) begin
        sup_proxy_ready = 1'b0;
        stop = 1'b1;
      end else begin
        if (sup_proxy_valid) seen[sup_proxy_mac]++;
        @(negedge clk);
        if (walk_done_count != done_before) fail("first walk ended before the held proxy");
      end
    end
    if (!seen.exists(early) || !seen.exists(base)) fail("early proxies not handed over first");

    // age every proxy, let the sweep remove them, then learn the set again
    proxy_forget = 16'd2;
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      tick = 1'b1;
      @(negedge clk);
      tick = 1'b0;
      repeat (20) @(negedge clk);
    end
    repeat (3000) @(negedge clk);
    proxy_forget = 16'd30000;
    frame(2, FAR_MAC, taker, 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, early, 16'd0, 16'h0800, 1'b0);
    foreach (set[i]) frame(2, FAR_MAC, set[i], 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, base, 16'd0, 16'h0800, 1'b0);
    send_op(2, make_op(0, FAR_MAC, late, 16'd0, 16'h0800, 1'b0));
    repeat (20) @(negedge clk);
    in_stash = 1'b0;
    for (int slot = STASH_SLOT; slot < STASH_SLOT + 8; slot++) begin
      read_slot(`CRS_TBL_PROXY, slot, words);
      if (words[0] != 0 && {words[2][15:0], words[1]} == base) in_stash = 1'b1;
    end
    if (!in_stash) fail("relearned proxy did not go to the stash");

    finish_walk(done_before, seen);
    expect_walk("walk 1", seen, '{early, base, held});

    stable = '{early, base, taker, set[0], set[1], set[2], set[3]};

    // second walk, the late proxy still provisional
    seen.delete();
    done_before = walk_done_count;
    start_walk();
    finish_walk(done_before, seen);
    expect_walk("walk 2", seen, stable);

    // third walk, held at its first proxy while the late frame ends
    seen.delete();
    done_before = walk_done_count;
    start_walk();
    while (!sup_proxy_valid) begin
      @(negedge clk);
      if (walk_done_count != done_before) fail("third walk ended with no proxy");
    end
    send_op(2, make_op(1, FAR_MAC, late, 16'd0, 16'h0800, 1'b0));
    repeat (20) @(negedge clk);
    finish_walk(done_before, seen);
    stable.push_back(late);
    expect_walk("walk 3", seen, stable);

    for (int n = 4; n <= 6; n++) begin
      seen.delete();
      done_before = walk_done_count;
      start_walk();
      finish_walk(done_before, seen);
      expect_walk($sformatf("walk %0d", n), seen, stable);
    end
  endtask

  // Proxies learned during a walk carry its mark, which the next walk clears row by row. In that
  // next walk, a refresh of each marked proxy is raced against the clear of its row: the walk is
  // held at a proxy in the row just before, and released a few cycles before or after the refresh
  // starts, a different offset for each pair. The walk after that runs without traffic and must
  // hand over every confirmed proxy exactly once.
  task automatic test_walk_race();
    localparam int ROW_BITS = `CRS_PROXY_ROW_W;
    localparam int PAIRS = 14;
    localparam int FIRST_OFFSET = -6;
    logic [47:0] anchor;
    logic [47:0] holder[PAIRS];
    logic [47:0] target[PAIRS];
    logic [47:0] stable[$];
    logic [47:0] mac;
    int seen[logic [47:0]];
    int done_before;
    int pair;

    // anchor in row 4, holders every 16 rows from 24, targets one row after their holder
    anchor = '0;
    while (anchor == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) == 4) anchor = mac;
    end
    for (int n = 0; n < PAIRS; n++) begin
      holder[n] = '0;
      target[n] = '0;
      while (holder[n] == '0) begin
        mac = {16'h0200, 32'($urandom)};
        if (row_of(mac, 0, ROW_BITS) == 24 + 16 * n) holder[n] = mac;
      end
      while (target[n] == '0) begin
        mac = {16'h0200, 32'($urandom)};
        if (row_of(mac, 0, ROW_BITS) == 25 + 16 * n) target[n] = mac;
      end
    end

    frame(2, FAR_MAC, anchor, 16'd0, 16'h0800, 1'b0);
    foreach (holder[n]) frame(2, FAR_MAC, holder[n], 16'd0, 16'h0800, 1'b0);
    repeat (20) @(negedge clk);

    // first walk, held at the anchor while the targets are learned
    done_before = walk_done_count;
    start_walk();
    while (!(sup_proxy_valid && sup_proxy_mac == anchor)) begin
      @(negedge clk);
      if (walk_done_count != done_before) fail("first walk ended before the anchor");
    end
    foreach (target[n]) frame(2, FAR_MAC, target[n], 16'd0, 16'h0800, 1'b0);
    repeat (20) @(negedge clk);
    finish_walk(done_before, seen);
    stable = '{anchor};
    foreach (holder[n]) stable.push_back(holder[n]);
    expect_walk("walk 1", seen, stable);

    // second walk, each holder released against the refresh of its target
    seen.delete();
    done_before = walk_done_count;
    start_walk();
    pair = 0;
    while (walk_done_count == done_before) begin
      sup_proxy_ready = 1'b1;
      #1;
      if (pair < PAIRS && sup_proxy_valid && sup_proxy_mac == holder[pair]) begin
        int offset = FIRST_OFFSET + pair;
        sup_proxy_ready = 1'b0;
        fork
          begin
            if (offset < 0) repeat (-offset) @(negedge clk);
            frame(2, FAR_MAC, target[pair], 16'd1, 16'h0800, 1'b0);
          end
          begin
            if (offset > 0) repeat (offset) @(negedge clk);
            @(negedge clk);
            sup_proxy_ready = 1'b1;
            #1;
            if (!(sup_proxy_valid && sup_proxy_mac == holder[pair]))
              fail($sformatf("walk 2 let go of held proxy %012x", holder[pair]));
            seen[holder[pair]]++;
            @(negedge clk);
            sup_proxy_ready = 1'b0;
          end
        join
        pair++;
      end else begin
        if (sup_proxy_valid) seen[sup_proxy_mac]++;
        @(negedge clk);
      end
    end
    sup_proxy_ready = 1'b0;
    if (pair != PAIRS) fail($sformatf("walk 2 offered %0d of %0d holders", pair, PAIRS));
    repeat (20) @(negedge clk);

    // third walk, no traffic
    foreach (target[n]) stable.push_back(target[n]);
    seen.delete();
    done_before = walk_done_count;
    start_walk();
    finish_walk(done_before, seen);
    expect_walk("walk 3", seen, stable);
  endtask

  // Stash slot of a live MAC, or -1
  task automatic find_in_stash(logic [47:0] mac, output int slot);
    logic [31:0] words[WORDS];
    slot = -1;
    for (int n = 4 * `CRS_PROXY_ROWS; n < 4 * `CRS_PROXY_ROWS + 8; n++) begin
      read_slot(`CRS_TBL_PROXY, n, words);
      if (words[0] != 0 && {words[2][15:0], words[1]} == mac) slot = n;
    end
  endtask

  task automatic pulse_tick();
    @(negedge clk);
    tick = 1'b1;
    @(negedge clk);
    tick = 1'b0;
  endtask

  // Five proxies share their four candidate rows, all ahead of a held walk. The fourth is learned
  // during the first walk, so it carries that walk's mark, and the fifth waits in the stash. In the
  // second walk, before the walk reaches their rows, ages are arranged so that relocation swaps the
  // marked proxy into the stash. After the second walk a refresh makes it the youngest, and
  // relocation swaps it back into a way. The third walk has the first walk's parity again. A
  // refresh neither learns nor confirms a proxy, so the second and third walks must each hand over
  // every proxy exactly once.
  task automatic test_walk_swap();
    localparam int ROW_BITS = `CRS_PROXY_ROW_W;
    localparam int SETTLE = 400;
    logic [47:0] basis[$];
    logic [47:0] set[$];
    logic [47:0] stable[$];
    logic [47:0] anchor;
    logic [47:0] base;
    logic [47:0] marked;
    logic [47:0] waiting;
    logic [47:0] mac;
    int seen[logic [47:0]];
    int done_before;
    int slot;
    bit far;

    row_kernel(ROW_BITS, basis);
    if (basis.size() < 4) fail("proxy hash kernel too small");
    anchor = '0;
    while (anchor == '0) begin
      mac = {16'h0200, 32'($urandom)};
      if (row_of(mac, 0, ROW_BITS) == 1) anchor = mac;
    end
    base = '0;
    while (base == '0) begin
      mac = {16'h0200, 32'($urandom)};
      far = 1'b1;
      for (int w = 0; w < 4; w++) if (row_of(mac, w, ROW_BITS) < 16) far = 1'b0;
      if (far) base = mac;
    end
    set.push_back(base);
    for (int n = 1; n <= 4; n++) begin
      mac = kernel_mac(base, basis, n);
      for (int w = 0; w < 4; w++)
      if (row_of(mac, w, ROW_BITS) != row_of(base, w, ROW_BITS))
        fail("kernel MAC does not share its rows");
      set.push_back(mac);
    end
    marked  = set[3];
    waiting = set[4];

    // three members fill three ways before any walk
    frame(2, FAR_MAC, anchor, 16'd0, 16'h0800, 1'b0);
    for (int n = 0; n < 3; n++) frame(2, FAR_MAC, set[n], 16'd0, 16'h0800, 1'b0);
    repeat (20) @(negedge clk);

    // first walk, held at the anchor while the last two members are learned
    done_before = walk_done_count;
    start_walk();
    while (!(sup_proxy_valid && sup_proxy_mac == anchor)) begin
      @(negedge clk);
      if (walk_done_count != done_before) fail("walk 1 ended before the anchor");
    end
    frame(2, FAR_MAC, marked, 16'd0, 16'h0800, 1'b0);
    frame(2, FAR_MAC, waiting, 16'd0, 16'h0800, 1'b0);
    repeat (SETTLE) @(negedge clk);
    find_in_stash(waiting, slot);
    if (slot < 0) fail("fifth member of the set did not go to the stash");
    finish_walk(done_before, seen);

    // the two members learned during the walk may or may not be in it
    foreach (seen[m])
      if (seen[m] != 1) fail($sformatf("walk 1: %012x handed over %0d times", m, seen[m]));
    seen.delete(marked);
    seen.delete(waiting);
    stable = '{anchor, set[0], set[1], set[2]};
    expect_walk("walk 1", seen, stable);

    // second walk, held at the anchor while the marked member is swapped into the stash
    seen.delete();
    done_before = walk_done_count;
    start_walk();
    while (!(sup_proxy_valid && sup_proxy_mac == anchor)) begin
      @(negedge clk);
      if (walk_done_count != done_before) fail("walk 2 ended before the anchor");
    end
    pulse_tick();
    for (int n = 0; n < 3; n++) frame(2, FAR_MAC, set[n], 16'd1, 16'h0800, 1'b0);
    frame(2, FAR_MAC, waiting, 16'd1, 16'h0800, 1'b0);
    repeat (SETTLE) @(negedge clk);
    if (walk_done_count != done_before) fail("walk 2 ended while held");
    find_in_stash(marked, slot);
    if (slot < 0) fail($sformatf("marked proxy %012x was not swapped into the stash", marked));
    finish_walk(done_before, seen);
    stable = '{anchor, set[0], set[1], set[2], set[3], set[4]};
    expect_walk("walk 2", seen, stable);

    // between walks, the marked member becomes the youngest and is swapped back into a way
    pulse_tick();
    frame(2, FAR_MAC, marked, 16'd1, 16'h0800, 1'b0);
    repeat (SETTLE) @(negedge clk);
    find_in_stash(marked, slot);
    if (slot >= 0) fail($sformatf("proxy %012x was not swapped back into a way", marked));

    // third walk, no ops
    seen.delete();
    done_before = walk_done_count;
    start_walk();
    finish_walk(done_before, seen);
    if (!seen.exists(marked))
      fail($sformatf("walk 3: proxy %012x missing, expected once (no op on it since walk 2)",
                     marked));
    expect_walk("walk 3", seen, stable);
  endtask

  // Hundreds of random MACs fill the candidate slots of some, so the stash, relocation and the
  // write buffer all take part. Every slot is then read back, and each entry must show up exactly
  // once with the fields its ops gave it, wherever it was placed.
  task automatic test_dense();
    localparam int PROXIES = 480;
    localparam int NODES = 250;
    logic [31:0] words[WORDS];
    int frames[logic [47:0]];
    int node_ports[logic [47:0]];
    int found[logic [47:0]];
    int seen[logic [47:0]];
    logic [47:0] mac;
    int in_stash;
    int handed;

    for (int n = 0; n < PROXIES; n++) begin
      mac = {8'h02, 8'(n >> 8), 32'($urandom)} & 48'hFEFF_FFFF_FFFF;
      if (frames.exists(mac)) continue;
      frames[mac] = 1;
      frame(2, FAR_MAC, mac, 16'd0, 16'h0800, 1'b0);
      if ($urandom_range(0, 3) == 0) begin
        frames[mac]++;
        frame(2, FAR_MAC, mac, 16'd0, 16'h0800, 1'b0);
      end
    end
    for (int n = 0; n < NODES; n++) begin
      mac = {8'h02, 8'h80 | 8'(n >> 8), 32'($urandom)};
      if (node_ports.exists(mac)) continue;
      node_ports[mac] = 0;
      for (int k = $urandom_range(1, 3); k > 0; k--) begin
        int port = $urandom_range(0, 1);
        node_ports[mac] |= 1 << port;
        sup_op(port, mac, 48'd0, 1'b0);
      end
    end
    repeat (50) @(negedge clk);
    if (node_refused_count != 0) fail($sformatf("%0d nodes refused below 256", node_refused_count));

    in_stash = 0;
    for (int slot = 0; slot < 4 * `CRS_PROXY_ROWS + 8; slot++) begin
      read_slot(`CRS_TBL_PROXY, slot, words);
      if (words[0] == 0) continue;
      mac = {words[2][15:0], words[1]};
      if (!frames.exists(mac)) fail($sformatf("proxy slot %0d holds unknown MAC %012x", slot, mac));
      if (found.exists(mac)) fail($sformatf("proxy %012x found twice", mac));
      found[mac] = 1;
      if (slot >= 4 * `CRS_PROXY_ROWS) in_stash++;
      if (words[0] != 32'h1 || words[3] != 0 || words[4] != frames[mac])
        fail($sformatf("proxy %012x in slot %0d reads %08x %08x %08x, %0d frames", mac, slot,
                       words[0], words[3], words[4], frames[mac]));
    end
    foreach (frames[m]) if (!found.exists(m)) fail($sformatf("proxy %012x is in no slot", m));
    $display("%0d proxies, %0d of them in the stash", found.size(), in_stash);

    found.delete();
    in_stash = 0;
    for (int slot = 0; slot < 4 * `CRS_NODE_ROWS + 8; slot++) begin
      read_slot(`CRS_TBL_NODE, slot, words);
      if (words[0] == 0) continue;
      mac = {words[2][15:0], words[1]};
      if (!node_ports.exists(mac)) fail($sformatf("node slot %0d holds unknown MAC %012x", slot, mac));
      if (found.exists(mac)) fail($sformatf("node %012x found twice", mac));
      found[mac] = 1;
      if (slot >= 4 * `CRS_NODE_ROWS) in_stash++;
      if (words[0] != {28'd0, 2'(node_ports[mac]), 2'b11} || words[4] != 0 || words[5] != 0)
        fail($sformatf("node %012x in slot %0d reads %08x, ports %0d", mac, slot, words[0],
                       node_ports[mac]));
    end
    foreach (node_ports[m]) if (!found.exists(m)) fail($sformatf("node %012x is in no slot", m));
    $display("%0d nodes, %0d of them in the stash", found.size(), in_stash);

    // one walk hands over every proxy once
    @(negedge clk);
    sup_walk_start = 1'b1;
    @(negedge clk);
    sup_walk_start = 1'b0;
    handed = 0;
    while (walk_done_count == 0) begin
      sup_proxy_ready = 1'(receiver_rng.next());
      #1;
      if (sup_proxy_valid && sup_proxy_ready) begin
        seen[sup_proxy_mac]++;
        handed++;
      end
      @(negedge clk);
    end
    sup_proxy_ready = 1'b0;
    if (handed != frames.size())
      fail($sformatf("walk handed over %0d proxies of %0d", handed, frames.size()));
    foreach (frames[m]) if (seen[m] != 1) fail($sformatf("walk handed %012x %0d times", m, seen[m]));
  endtask

  // Twelve MACs share all four candidate rows, so four fill the ways, eight the stash, and the next
  // one is refused. Relocation finds no room for them. Ops on one MAC two cycles apart must see
  // each other's writes through the write buffer.
  task automatic test_stash_full();
    localparam int FITS = 4 + 8;
    logic [47:0] basis[$];
    logic [47:0] macs[$];
    logic [47:0] mac;
    logic [31:0] words[WORDS];
    int frames[logic [47:0]];
    int found[logic [47:0]];
    int seen[logic [47:0]];
    int in_stash;
    int proxy_refused;
    int handed;

    // proxy table
    row_kernel(`CRS_PROXY_ROW_W, basis);
    if (basis.size() < 4) fail("proxy hash kernel too small");
    for (int n = 1; n <= FITS + 1; n++) begin
      mac = kernel_mac(48'h02_00_00_60_00_00, basis, n);
      for (int w = 0; w < 4; w++)
        if (row_of(mac, w, `CRS_PROXY_ROW_W) != row_of(48'h02_00_00_60_00_00, w, `CRS_PROXY_ROW_W))
          fail("kernel MAC does not share its rows");
      macs.push_back(mac);
    end
    proxy_refused = 0;
    for (int n = 0; n < FITS + 1; n++) begin
      frame(2, FAR_MAC, macs[n], 16'd0, 16'h0800, 1'b0);
      if (n < FITS) begin
        frames[macs[n]] = 1;
        if (last_mask[2] != 4'b0011) fail($sformatf("proxy %0d not sent to A and B", n));
      end else if (last_mask[2] != 4'b0000) begin
        fail("frame of a proxy that cannot be learned not dropped");
      end
    end
    if (proxy_refused_count != 1)
      fail($sformatf("%0d proxies refused, expected 1", proxy_refused_count));

    // a second frame of each stash proxy finds its own entry
    for (int n = 4; n < FITS; n++) begin
      frame(2, FAR_MAC, macs[n], 16'd0, 16'h0800, 1'b0);
      frames[macs[n]]++;
    end
    repeat (20) @(negedge clk);

    in_stash = 0;
    for (int slot = 0; slot < 4 * `CRS_PROXY_ROWS + 8; slot++) begin
      read_slot(`CRS_TBL_PROXY, slot, words);
      if (words[0] == 0) continue;
      mac = {words[2][15:0], words[1]};
      if (!frames.exists(mac)) fail($sformatf("proxy slot %0d holds unknown MAC %012x", slot, mac));
      if (found.exists(mac)) fail($sformatf("proxy %012x found twice", mac));
      found[mac] = 1;
      if (slot >= 4 * `CRS_PROXY_ROWS) in_stash++;
      if (words[0] != 32'h1 || words[4] != frames[mac])
        fail($sformatf("proxy %012x in slot %0d reads %08x %08x, %0d frames", mac, slot, words[0],
                       words[4], frames[mac]));
    end
    if (found.size() != FITS || in_stash != 8)
      fail($sformatf("%0d proxies found, %0d in the stash", found.size(), in_stash));

    @(negedge clk);
    sup_walk_start = 1'b1;
    @(negedge clk);
    sup_walk_start = 1'b0;
    handed = 0;
    while (walk_done_count == 0) begin
      sup_proxy_ready = 1'(receiver_rng.next());
      #1;
      if (sup_proxy_valid && sup_proxy_ready) begin
        seen[sup_proxy_mac]++;
        handed++;
      end
      @(negedge clk);
    end
    sup_proxy_ready = 1'b0;
    if (handed != FITS) fail($sformatf("walk handed over %0d proxies of %0d", handed, FITS));
    foreach (frames[m]) if (seen[m] != 1) fail($sformatf("walk handed %012x %0d times", m, seen[m]));

    // One way proxy ages out while the others are refreshed, so a stash entry must move into its
    // slot.
    proxy_forget = 16'd5;
    for (int n = 0; n < 6; n++) begin
      @(negedge clk);
      tick = 1'b1;
      @(negedge clk);
      tick = 1'b0;
      if (n == 2) for (int k = 1; k < FITS; k++) frame(2, FAR_MAC, macs[k], 16'd0, 16'h0800, 1'b0);
    end
    repeat (2000) @(negedge clk);
    found.delete();
    in_stash = 0;
    for (int slot = 0; slot < 4 * `CRS_PROXY_ROWS + 8; slot++) begin
      read_slot(`CRS_TBL_PROXY, slot, words);
      if (words[0] == 0) continue;
      mac = {words[2][15:0], words[1]};
      if (mac == macs[0]) fail($sformatf("aged proxy still in slot %0d", slot));
      found[mac] = 1;
      if (slot >= 4 * `CRS_PROXY_ROWS) in_stash++;
    end
    if (found.size() != FITS - 1 || in_stash != 7)
      fail($sformatf("%0d proxies left after aging, %0d in the stash", found.size(), in_stash));
    proxy_forget = 16'd30000;

    // node table, ops on one node two cycles apart
    row_kernel(`CRS_NODE_ROW_W, basis);
    macs.delete();
    for (int n = 1; n <= FITS + 1; n++) macs.push_back(kernel_mac(48'h02_00_00_70_00_00, basis, n));
    @(negedge clk);
    sup_op_valid = 1'b1;
    for (int n = 0; n < 2 * FITS + 2; n++) begin
      sup_op_data = '0;
      sup_op_data[`CRS_SUP_PORT] = n[0];
      sup_op_data[`CRS_SUP_NODE] = macs[n/2];
      forever begin
        #1;
        if (sup_op_ready) break;
        @(negedge clk);
      end
      @(negedge clk);
    end
    sup_op_valid = 1'b0;
    repeat (20) @(negedge clk);
    if (node_refused_count != 2)
      fail($sformatf("%0d node ops refused, expected the 2 of the thirteenth node",
                     node_refused_count));
    found.delete();
    in_stash = 0;
    for (int slot = 0; slot < 4 * `CRS_NODE_ROWS + 8; slot++) begin
      read_slot(`CRS_TBL_NODE, slot, words);
      if (words[0] == 0) continue;
      mac = {words[2][15:0], words[1]};
      if (found.exists(mac)) fail($sformatf("node %012x found twice", mac));
      found[mac] = 1;
      if (slot >= 4 * `CRS_NODE_ROWS) in_stash++;
      if (words[0] != 32'h0F) fail($sformatf("node %012x in slot %0d reads %08x", mac, slot, words[0]));
    end
    if (found.size() != FITS || in_stash != 8)
      fail($sformatf("%0d nodes found, %0d in the stash", found.size(), in_stash));
  endtask

  // Table reads under back-to-back header and end ops on every port must still be answered in
  // time, because they take issue slots at end-of-frame priority.
  task automatic test_read_load();
    logic [31:0] words[WORDS];
    bit traffic;
    traffic = 1'b1;
    fork
      for (int p = 0; p < NPORTS; p++) begin
        automatic int port = p;
        fork
          begin
            int seq = 0;
            while (traffic) begin
              frame(port, GROUP_MAC, (port == 3) ? OWN_MAC : 48'h02_00_00_50_00_00 | 48'(port),
                    16'(seq), 16'h0800, port < 2);
              seq++;
            end
          end
        join_none
      end
      begin
        repeat (50) @(negedge clk);
        for (int n = 0; n < 60; n++) read_slot(2'(n % 3), $urandom_range(0, 1100), words);
        traffic = 1'b0;
      end
    join
    repeat (100) @(negedge clk);
  endtask

  // ISSUE PHASE
  // Requests are raised in every phase of the issue slots, one at a time. None may be granted in
  // the cycle it is raised, and an idle engine grants it within two cycles.
  localparam int IDLE_ISSUE_MAX = 2;

  task automatic check_wait(string what, int waited);
    if (waited == 0) fail($sformatf("%s granted in the cycle it was raised", what));
    if (waited > IDLE_ISSUE_MAX)
      fail($sformatf("%s waited %0d cycles on an idle engine", what, waited));
  endtask

  task automatic timed_op(int port, logic [OP_W-1:0] op);
    int waited = 0;
    @(negedge clk);
    op_valid[port] = 1'b1;
    op_data[port*OP_W+:OP_W] = op;
    forever begin
      #1;
      if (op_ready[port]) break;
      @(negedge clk);
      waited++;
    end
    check_wait($sformatf("op on port %0d", port), waited);
    @(negedge clk);
    op_valid[port] = 1'b0;
  endtask

  task automatic test_issue_phase();
    logic [47:0] node = 48'h02_00_00_00_03_00;
    logic [47:0] source;
    int waited;

    for (int phase = 0; phase < 4; phase++) begin
      for (int port = 0; port < NPORTS; port++) begin
        repeat (phase + 4) @(negedge clk);
        source = port == int'(`CRS_PORT_HOST) ? OWN_MAC : node + 48'(port);
        got_decision[port] = 1'b0;
        timed_op(port, make_op(0, FAR_MAC, source, 16'(phase), 16'h0800, port < 2));
        repeat (`CRS_LK_DEC_AT + 2) @(negedge clk);
        if (!got_decision[port]) fail($sformatf("no decision on port %0d", port));
        repeat (phase) @(negedge clk);
        timed_op(port, make_op(1, FAR_MAC, source, 16'(phase), 16'h0800, port < 2));
      end

      repeat (phase + 4) @(negedge clk);
      sup_op_valid = 1'b1;
      sup_op_data = '0;
      sup_op_data[`CRS_SUP_NODE] = node;
      waited = 0;
      forever begin
        #1;
        if (sup_op_ready) break;
        @(negedge clk);
        waited++;
      end
      check_wait("supervision op", waited);
      @(negedge clk);
      sup_op_valid = 1'b0;

      repeat (phase + 4) @(negedge clk);
      tbl_req_valid = 1'b1;
      tbl_req_table = `CRS_TBL_NODE;
      tbl_req_slot = '0;
      waited = 0;
      forever begin
        #1;
        if (tbl_req_ready) break;
        @(negedge clk);
        waited++;
      end
      check_wait("table read", waited);
      @(negedge clk);
      tbl_req_valid = 1'b0;
      while (!tbl_rsp_valid) @(negedge clk);
    end
  endtask

  `include "crs_lookup_sweep.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sup_learn";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failed = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    tick = 1'b0;
    ring_on = 1'b1;
    redbox_on = 1'b1;
    proxy_forget = 16'd30000;
    op_valid = '0;
    op_data = '0;
    sup_op_valid = 1'b0;
    sup_op_data = '0;
    tbl_req_valid = 1'b0;
    tbl_req_table = '0;
    tbl_req_slot = '0;
    sup_walk_start = 1'b0;
    sup_proxy_ready = 1'b0;
    sup_rx_count = 0;
    node_refused_count = 0;
    proxy_refused_count = 0;
    walk_done_count = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
      if (cycle > INIT_LIMIT) fail("init_done not high");
    end

    case (test_name)
      "sup_learn":  test_sup_learn();
      "table_read": test_table_read();
      "host_sup":   test_host_sup();
      "proxy_walk": test_proxy_walk();
      "read_load":  test_read_load();
      "dense":      test_dense();
      "stash_full": test_stash_full();
      "walk_relearn": test_walk_relearn();
      "walk_marks": test_walk_marks();
      "walk_race":  test_walk_race();
      "walk_swap":  test_walk_swap();
      "issue_phase": test_issue_phase();
      "sweep_starve": test_sweep_starve();
      default:      fail("unknown test");
    endcase
    repeat (20) @(negedge clk);
    if (!failed) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
