// Unit testbench of the supervision sender, the host input mux and the supervision receivers.
`include "crs_defs.vh"

module crs_sup_tb;

  import crs_rng_pkg::*;

  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  typedef byte unsigned bytes_t[$];

  localparam logic [47:0] OWN_MAC = 48'h02_11_22_33_44_55;
  localparam logic [7:0] SUP_DA = 8'h5A;
  localparam int TICK_CYCLES = 97;
  localparam int INIT_CYCLES = 40;
  localparam longint WATCHDOG_CYCLES = 2000000;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  logic                  tick;
  logic                  reboot_active;
  logic                  init_done;
  logic [          47:0] cfg_own_mac;
  logic [           7:0] cfg_sup_da;
  logic [          15:0] cfg_sup_interval;
  logic                  cfg_ring_on;
  logic                  cfg_redbox_on;

  wire                   sup_walk_start;
  logic                  sup_proxy_valid;
  wire                   sup_proxy_ready;
  logic [          47:0] sup_proxy_mac;
  logic                  sup_walk_done;
  wire  [           7:0] sup_tdata;
  wire                   sup_tvalid;
  wire                   sup_tready;
  wire                   sup_tlast;
  wire                   ev_sup_tx;

  logic [           7:0] host_tdata;
  logic                  host_tvalid;
  wire                   host_tready;
  logic                  host_tlast;
  logic                  host_tuser;
  wire  [           7:0] in_tdata;
  wire                   in_tvalid;
  logic                  in_tready;
  wire                   in_tlast;
  wire                   in_tuser;

  logic [           7:0] ring_tdata       [2];
  logic                  ring_tvalid      [2];
  logic                  ring_tlast       [2];
  logic                  ring_tuser       [2];
  wire                   rx_valid         [2];
  wire                   rx_ready         [2];
  wire  [`CRS_SUP_W-1:0] rx_data          [2];
  wire                   op_valid;
  logic                  op_ready;
  wire  [`CRS_SUP_W-1:0] op_data;

  // DUT
  crs_sup_tx u_sup_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .reboot_active   (reboot_active),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_sup_da      (cfg_sup_da),
      .cfg_sup_interval(cfg_sup_interval),
      .cfg_ring_on     (cfg_ring_on),
      .cfg_redbox_on   (cfg_redbox_on),
      .sup_walk_start  (sup_walk_start),
      .sup_proxy_valid (sup_proxy_valid),
      .sup_proxy_ready (sup_proxy_ready),
      .sup_proxy_mac   (sup_proxy_mac),
      .sup_walk_done   (sup_walk_done),
      .m_tdata         (sup_tdata),
      .m_tvalid        (sup_tvalid),
      .m_tready        (sup_tready),
      .m_tlast         (sup_tlast),
      .ev_sup_tx       (ev_sup_tx)
  );

  crs_host_mux u_host_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_host_tdata (host_tdata),
      .s_host_tvalid(host_tvalid),
      .s_host_tready(host_tready),
      .s_host_tlast (host_tlast),
      .s_host_tuser (host_tuser),
      .s_sup_tdata  (sup_tdata),
      .s_sup_tvalid (sup_tvalid),
      .s_sup_tready (sup_tready),
      .s_sup_tlast  (sup_tlast),
      .m_tdata      (in_tdata),
      .m_tvalid     (in_tvalid),
      .m_tready     (in_tready),
      .m_tlast      (in_tlast),
      .m_tuser      (in_tuser)
  );

  for (genvar p = 0; p < 2; p++) begin : g_rx
    crs_sup_rx #(
        .PORT(p)
    ) u_sup_rx (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg_own_mac (cfg_own_mac),
        .cfg_ring_on (cfg_ring_on),
        .s_tdata     (ring_tdata[p]),
        .s_tvalid    (ring_tvalid[p]),
        .s_tready    (rst_n),
        .s_tlast     (ring_tlast[p]),
        .s_tuser     (ring_tuser[p]),
        .sup_op_valid(rx_valid[p]),
        .sup_op_ready(rx_ready[p]),
        .sup_op_data (rx_data[p])
    );
  end

  crs_sup_rx_merge u_merge (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_valid(rx_valid[0]),
      .a_ready(rx_ready[0]),
      .a_data (rx_data[0]),
      .b_valid(rx_valid[1]),
      .b_ready(rx_ready[1]),
      .b_data (rx_data[1]),
      .m_valid(op_valid),
      .m_ready(op_ready),
      .m_data (op_data)
  );

  // CLOCK, TICK AND INIT
  longint cycle;
  bit     running;

  initial begin
    clk = 1'b0;
    running = 1'b1;
    while (running) #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  int tick_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= 0;
      tick <= 1'b0;
      init_done <= 1'b0;
    end else begin
      tick_count <= (tick_count == TICK_CYCLES - 1) ? 0 : tick_count + 1;
      tick <= (tick_count == TICK_CYCLES - 1);
      init_done <= (cycle >= longint'(INIT_CYCLES));
    end
  end

  // RESULT
  string test_name;
  int    seed;

  // STIMULUS STREAMS
  // The host source, the ingress tready, the op receiver and the walk responder act at cycles
  // the design picks, so each draws from a stream of its own.
  crs_rng host_rng = seeded_stream(0);
  crs_rng ready_rng = seeded_stream(1);
  crs_rng op_rng = seeded_stream(2);
  crs_rng walk_rng = seeded_stream(3);
  bit    failed;
  int    checks;

  task automatic fail(string reason);
    if (failed) return;
    failed = 1;
    $display("cycle %0d: %s", cycle, reason);
    $display("TEST FAILED %s: %s", test_name, reason);
    running = 1'b0;
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
  end

  function automatic string hex(bytes_t data);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02h ", data[i])};
    return text;
  endfunction

  // EXPECTED SUPERVISION FRAME, as the specification lays it out
  // MAC_LO, MAC_HI and SUP_DA count as they were when the frame was loaded.
  function automatic bytes_t sup_frame(logic [15:0] sequence_number, logic [47:0] mac, bit proxy,
                                       logic [47:0] own_mac, logic [7:0] sup_da);
    bytes_t data;
    data = '{8'h01, 8'h15, 8'h4E, 8'h00, 8'h01, sup_da};
    for (int i = 5; i >= 0; i--) data.push_back(own_mac[8*i+:8]);
    data.push_back(8'h88);
    data.push_back(8'hFB);
    data.push_back(8'h00);
    data.push_back(8'h01);
    data.push_back(sequence_number[15:8]);
    data.push_back(sequence_number[7:0]);
    data.push_back(8'd23);
    data.push_back(8'd6);
    for (int i = 5; i >= 0; i--) data.push_back(mac[8*i+:8]);
    if (proxy) begin
      data.push_back(8'd30);
      data.push_back(8'd6);
      for (int i = 5; i >= 0; i--) data.push_back(own_mac[8*i+:8]);
    end
    data.push_back(8'd0);
    data.push_back(8'd0);
    while (data.size() < 60) data.push_back(8'd0);
    return data;
  endfunction

  // HOST SOURCE
  // Host frames start with DA byte 0x02, so that they cannot be taken for supervision frames.
  bytes_t host_queue                                                           [$];
  bytes_t host_sent                                                            [$];
  int     host_gap_max;
  int     host_length_max;
  bit     host_first;  // the first frame after init is discarded by the design

  initial begin
    host_tvalid = 1'b0;
    host_tdata  = 8'd0;
    host_tlast  = 1'b0;
    host_tuser  = 1'b0;
  end

  // Drivers change their outputs at the falling edge, and a monitor at the rising edge tells
  // them that a beat was taken.
  bit host_taken;

  always @(posedge clk) begin
    if (host_tvalid && host_tready) host_taken = 1;
  end

  task automatic host_send(bytes_t data);
    for (int i = 0; i < data.size(); i++) begin
      @(negedge clk);
      host_tdata  = data[i];
      host_tvalid = 1'b1;
      host_tlast  = (i == data.size() - 1);
      host_tuser  = (i == data.size() - 1) && data[1][0];
      host_taken  = 0;
      do @(negedge clk); while (!host_taken);
      host_tvalid = 1'b0;
      if (i != data.size() - 1 && host_rng.range(0, 7) == 0)
        repeat (host_rng.range(0, 4)) @(negedge clk);
    end
  endtask

  function automatic bytes_t host_frame();
    bytes_t data;
    int length = host_rng.range(1, host_length_max);
    data.push_back(8'h02);
    for (int i = 1; i < length; i++) data.push_back(8'(host_rng.next()));
    return data;
  endfunction

  // Runs until stopped, sending frames from the queue with random gaps.
  bit host_stop;

  task automatic host_driver();
    while (!host_stop) begin
      if (host_queue.size() == 0) begin
        @(posedge clk);
        continue;
      end
      begin
        bytes_t data = host_queue.pop_front();
        if (host_first) host_first = 0;
        else host_sent.push_back(data);
        host_send(data);
      end
      if (host_gap_max > 0) repeat (host_rng.range(0, host_gap_max)) @(posedge clk);
    end
  endtask

  // INGRESS SIDE OF THE MUX
  int     ready_percent;
  bytes_t in_frame;
  bit     closing_seen;
  bytes_t sup_seen      [$];
  longint sup_end_cycle [$];
  int     host_checked;

  always @(posedge clk) begin
    in_tready <= rst_n && (ready_rng.range(0, 99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && in_tvalid && in_tready) begin
      if (!closing_seen) begin
        if (!(in_tlast && in_tuser)) fail("first beat into the ingress is not the closing beat");
        closing_seen = 1;
      end else begin
        in_frame.push_back(in_tdata);
        if (in_tlast) begin
          if (in_frame[0] == 8'h01) begin
            if (in_tuser) fail("supervision frame with tuser set");
            sup_seen.push_back(in_frame);
            sup_end_cycle.push_back(cycle);
          end else begin
            bytes_t want;
            if (host_sent.size() == 0) fail($sformatf("host frame not sent: %s", hex(in_frame)));
            want = host_sent.pop_front();
            if (in_frame != want)
              fail($sformatf("host frame %s, expected %s", hex(in_frame), hex(want)));
            if (in_tuser != want[1][0]) fail("host frame tuser changed");
            host_checked++;
          end
          in_frame.delete();
        end
      end
    end
  end

  // PROXY WALK RESPONDER
  // Each walk hands over a few random proxies with gaps, then ends. Handshakes are logged with
  // the mode of that cycle, which decides whether a frame is built for that proxy.
  typedef struct {
    logic [47:0] mac;
    bit          built;
  } proxy_t;
  proxy_t proxies_taken   [$];
  int     walk_max;
  int     walks;
  longint walk_done_cycle;

  initial begin
    sup_proxy_valid = 1'b0;
    sup_proxy_mac   = 48'd0;
    sup_walk_done   = 1'b0;
  end

  bit proxy_taken;

  always @(posedge clk) begin
    if (sup_proxy_valid && sup_proxy_ready) begin
      proxies_taken.push_back('{sup_proxy_mac, cfg_ring_on && cfg_redbox_on});
      proxy_taken = 1;
    end
  end

  task automatic walk_responder();
    forever begin
      @(posedge clk);
      if (!(rst_n && sup_walk_start)) continue;
      walks++;
      repeat (walk_rng.range(0, 3)) @(posedge clk);
      for (int k = walk_rng.range(0, walk_max); k > 0; k--) begin
        @(negedge clk);
        sup_proxy_valid = 1'b1;
        sup_proxy_mac   = {8'h0C, 32'(walk_rng.next()), 8'(k)};
        proxy_taken     = 0;
        do @(negedge clk); while (!proxy_taken);
        sup_proxy_valid = 1'b0;
        repeat (walk_rng.range(0, 2)) @(negedge clk);
      end
      @(negedge clk);
      sup_walk_done = 1'b1;
      @(negedge clk);
      walk_done_cycle = cycle;
      sup_walk_done   = 1'b0;
    end
  endtask

  // ROUND LOG
  // A round starts two cycles before the SUP_TX pulse of its node frame.
  longint tick_cycles [$];
  longint built_cycles[$];
  bit     ring_on_at  [longint];

  logic [47:0] own_mac_before;
  logic [ 7:0] sup_da_before;
  logic [47:0] own_mac_loaded[$];
  logic [ 7:0] sup_da_loaded [$];

  always @(posedge clk) begin
    if (rst_n && tick) tick_cycles.push_back(cycle);
    if (rst_n && ev_sup_tx) begin
      built_cycles.push_back(cycle);
      own_mac_loaded.push_back(own_mac_before);
      sup_da_loaded.push_back(sup_da_before);
    end
    own_mac_before <= cfg_own_mac;
    sup_da_before  <= cfg_sup_da;
  end

  // Register writes at random cycles, most of them inside a frame
  bit registers_change;

  task automatic register_writer();
    while (registers_change) begin
      repeat ($urandom_range(5, 90)) @(posedge clk);
      if ($urandom_range(1) == 1) cfg_own_mac <= {8'h02, 8'($urandom), 32'($urandom)};
      else cfg_sup_da <= 8'($urandom);
    end
  endtask

  // SENDER TEST
  // Frames are checked in order against the node and the proxies handed over. Round starts are
  // checked against the ticks: the first at the first tick after the reboot interval, and each
  // later one at the interval's tick, or after the previous round ends when that is later.
  task automatic test_sender(int rounds, int interval, bit toggle_mode);
    int            frames_expected;
    int            round_count;
    longint        reboot_end;
    longint        previous_start;
    longint        previous_end;
    logic   [15:0] sequence_number;
    int            taken_index;

    cfg_sup_interval = 16'(interval);
    reboot_end = longint'(INIT_CYCLES) + longint'(3 * TICK_CYCLES + 11);
    wait (cycle >= reboot_end);
    @(posedge clk);
    reboot_active <= 1'b0;

    // Mode changes between and inside rounds
    fork
      begin
        while (toggle_mode && round_count < rounds) begin
          repeat ($urandom_range(TICK_CYCLES * 2, TICK_CYCLES * 9)) @(posedge clk);
          cfg_redbox_on <= $urandom_range(3) != 0;
          cfg_ring_on   <= $urandom_range(4) != 0;
        end
        cfg_ring_on   <= 1'b1;
        cfg_redbox_on <= 1'b1;
      end
      begin
        while (round_count < rounds) begin
          @(posedge clk);
          if (host_queue.size() < 3) host_queue.push_back(host_frame());
          ring_on_at[cycle] = cfg_ring_on;
          // a round is over once every frame built has been seen
          if (sup_seen.size() > 0) begin
            bytes_t frame = sup_seen.pop_front();
            bytes_t want;
            bit proxy = (frame.size() > 26) && (frame[26] == 8'd30);
            if (!proxy) begin
              longint start;
              if (built_cycles.size() <= frames_expected)
                fail("node frame seen with no SUP_TX pulse");
              start = built_cycles[frames_expected] - 2;
              check_round_start(start, round_count == 0, reboot_end, previous_start, previous_end,
                                interval);
              previous_start = start;
              round_count++;
              want = sup_frame(sequence_number, own_mac_loaded[frames_expected], 0,
                               own_mac_loaded[frames_expected], sup_da_loaded[frames_expected]);
            end else begin
              while (taken_index < proxies_taken.size() && !proxies_taken[taken_index].built)
              taken_index++;
              if (taken_index >= proxies_taken.size())
                fail($sformatf("proxy frame with no proxy handed over: %s", hex(frame)));
              want = sup_frame(sequence_number, proxies_taken[taken_index].mac, 1,
                               own_mac_loaded[frames_expected], sup_da_loaded[frames_expected]);
              taken_index++;
            end
            if (frame != want)
              fail($sformatf("supervision frame %s, expected %s", hex(frame), hex(want)));
            previous_end = sup_end_cycle.pop_front();
            sequence_number++;
            frames_expected++;
            checks++;
          end
        end
      end
    join

    // Proxies handed over but not built, and the last frames
    repeat (2000) @(posedge clk);
    while (taken_index < proxies_taken.size() && !proxies_taken[taken_index].built) taken_index++;
    if (built_cycles.size() < frames_expected)
      fail($sformatf("%0d frames seen, %0d SUP_TX pulses", frames_expected, built_cycles.size()));
    $display(
        "%0d rounds, %0d supervision frames, %0d walks, %0d proxies handed over, %0d host frames",
        round_count, frames_expected, walks, proxies_taken.size(), host_checked);
    if (host_checked == 0) fail("no host frame checked");
  endtask

  task automatic check_round_start(longint start, bit first, longint reboot_end,
                                   longint previous_start, longint previous_end, int interval);
    longint due;
    int counted;
    due = -1;
    counted = 0;
    foreach (tick_cycles[i]) begin
      if (first && tick_cycles[i] > reboot_end + 1) begin
        due = tick_cycles[i];
        break;
      end
      if (!first && tick_cycles[i] > previous_start) begin
        counted++;
        if (counted >= interval) begin
          due = tick_cycles[i];
          break;
        end
      end
    end
    if (due < 0) fail($sformatf("round started at %0d with too few ticks before it", start));
    if (start < due) fail($sformatf("round started at %0d, due at %0d", start, due));
    if (ring_on_at.exists(start) && !ring_on_at[start])
      fail($sformatf("round started at %0d with ring_on clear", start));
    // Late only while the previous round ran, or while ring_on was clear
    if (start > due) begin
      bit ring_off = 0;
      longint latest;
      for (longint c = due; c < start; c++)
      if (ring_on_at.exists(c) && !ring_on_at[c]) ring_off = 1;
      latest = first ? due : (previous_end > walk_done_cycle ? previous_end : walk_done_cycle) + 4;
      if (latest < due) latest = due;
      if (!ring_off && start > latest)
        fail($sformatf(
             "round started at %0d, due at %0d, previous round ended at %0d",
             start,
             due,
             previous_end
             ));
    end
  endtask

  // RECEIVER TEST
  typedef struct {
    int          port;
    logic [47:0] node;
    logic [47:0] redbox;
    bit          redbox_valid;
  } op_t;
  op_t ops_expected[2][$];
  int  ops_seen;
  int  ops_wanted;

  always @(posedge clk) begin
    op_ready <= 1'(op_rng.next());
  end

  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready) begin
      automatic int port = int'(op_data[`CRS_SUP_PORT]);
      op_t want;
      if (ops_expected[port].size() == 0)
        fail($sformatf("op from port %0d not expected, node %012h", port, op_data[`CRS_SUP_NODE]));
      want = ops_expected[port].pop_front();
      if (op_data[`CRS_SUP_NODE] != want.node ||
          op_data[`CRS_SUP_REDBOX_VALID] != want.redbox_valid ||
          op_data[`CRS_SUP_REDBOX] != (want.redbox_valid ? want.redbox : 48'd0))
        fail($sformatf(
             "op from port %0d: node %012h, RedBox %0b %012h, expected %012h, %0b %012h",
             port,
             op_data[`CRS_SUP_NODE],
             op_data[`CRS_SUP_REDBOX_VALID],
             op_data[`CRS_SUP_REDBOX],
             want.node,
             want.redbox_valid,
             want.redbox
             ));
      ops_seen++;
    end
  end

  typedef enum {
    RX_GOOD,
    RX_GOOD_REDBOX,
    RX_BAD_REDBOX_LENGTH,
    RX_BAD_FCS,
    RX_BAD_LSDU,
    RX_OWN_SA,
    RX_NOT_SUP,
    RX_UNTAGGED,
    RX_BAD_NODE_TLV,
    RX_SHORT,
    RX_LONG,
    RX_LONGEST,
    RX_DATA
  } rx_kind_t;

  // Builds a ring frame of the kind asked for and says whether it must make an op.
  function automatic bytes_t rx_frame(int port, rx_kind_t kind, bit vlan, output op_t op,
                                      output bit want);
    bytes_t data;
    logic [47:0] sa = {8'h0A, 32'($urandom), 8'(port)};
    logic [47:0] node = {8'h0A, 40'($urandom)};
    logic [47:0] redbox = {8'h0E, 40'($urandom)};
    int length;
    int header;
    bit redbox_tlv = kind inside {RX_GOOD_REDBOX, RX_BAD_REDBOX_LENGTH};
    if (kind == RX_OWN_SA) sa = OWN_MAC;
    header = vlan ? 18 : 14;
    length = header + 6 + 40 + 6 * $urandom_range(1);
    if (kind == RX_SHORT) length = 58;
    if (kind == RX_LONG) length = 1537 + $urandom_range(40);
    if (kind == RX_LONGEST) length = 1536;
    if (kind == RX_DATA) length = $urandom_range(60, 200);
    data = '{8'h01, 8'h15, 8'h4E, 8'h00, 8'h01, 8'h00};
    for (int i = 5; i >= 0; i--) data.push_back(sa[8*i+:8]);
    if (vlan) data = {data, 8'h81, 8'h00, 8'h20, 8'h05};
    if (kind != RX_UNTAGGED) begin
      logic [11:0] lsdu = 12'(length - header);
      if (kind == RX_BAD_LSDU) lsdu = lsdu + 12'd2;
      data = {
        data, 8'h89, 8'h2F, 8'({3'd0, 1'(port), lsdu[11:8]}), lsdu[7:0], 8'($urandom), 8'($urandom)
      };
    end
    if (kind inside {RX_NOT_SUP, RX_DATA}) data = {data, 8'h08, 8'h00};
    else data = {data, 8'h88, 8'hFB};
    data = {data, 8'h00, 8'h01, 8'($urandom), 8'($urandom)};
    data = {data, (kind == RX_BAD_NODE_TLV) ? 8'd30 : 8'd23, 8'd6};
    for (int i = 5; i >= 0; i--) data.push_back(node[8*i+:8]);
    if (redbox_tlv) begin
      data = {data, 8'd30, (kind == RX_BAD_REDBOX_LENGTH) ? 8'd5 : 8'd6};
      for (int i = 5; i >= 0; i--) data.push_back(redbox[8*i+:8]);
    end
    data = {data, 8'd0, 8'd0};
    while (data.size() < length) data.push_back((kind == RX_DATA) ? 8'($urandom) : 8'd0);
    while (data.size() > length) void'(data.pop_back());
    want = kind inside {RX_GOOD, RX_GOOD_REDBOX, RX_BAD_REDBOX_LENGTH, RX_LONGEST};
    op   = '{port, node, redbox, kind == RX_GOOD_REDBOX};
    return data;
  endfunction

  task automatic ring_send(int port, bytes_t data, bit bad_fcs);
    for (int i = 0; i < data.size(); i++) begin
      ring_tdata[port]  <= data[i];
      ring_tvalid[port] <= 1'b1;
      ring_tlast[port]  <= (i == data.size() - 1);
      ring_tuser[port]  <= bad_fcs && (i == data.size() - 1);
      @(posedge clk);
      ring_tvalid[port] <= 1'b0;
      // line rate is three beats in eight cycles
      if ($urandom_range(2) == 0) repeat ($urandom_range(1, 2)) @(posedge clk);
    end
    ring_tlast[port] <= 1'b0;
    ring_tuser[port] <= 1'b0;
  endtask

  task automatic ring_driver(int port, int frames, bit ring_on);
    for (int k = 0; k < frames; k++) begin
      rx_kind_t kind = rx_kind_t'($urandom_range(RX_DATA));
      bit vlan = $urandom_range(3) == 0;
      bit want;
      op_t op;
      bytes_t data = rx_frame(port, kind, vlan, op, want);
      ring_send(port, data, kind == RX_BAD_FCS);
      if (want && ring_on) begin
        ops_expected[port].push_back(op);
        ops_wanted++;
      end
      repeat ($urandom_range(1, 30)) @(posedge clk);
    end
  endtask

  task automatic test_receiver(int batches);
    // The first frame after reset on each port is discarded as the ingress discards it.
    fork
      begin
        bit  want;
        op_t op;
        ring_send(0, rx_frame(0, RX_GOOD, 0, op, want), 0);
      end
      begin
        bit  want;
        op_t op;
        ring_send(1, rx_frame(1, RX_GOOD, 1, op, want), 0);
      end
    join
    for (int b = 0; b < batches; b++) begin
      bit ring_on = (b % 4) != 3;
      cfg_ring_on <= ring_on;
      repeat (4) @(posedge clk);
      fork
        ring_driver(0, 40, ring_on);
        ring_driver(1, 40, ring_on);
      join
      repeat (8) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (ops_expected[0].size() + ops_expected[1].size() != 0)
      fail($sformatf("%0d ops missing", ops_expected[0].size() + ops_expected[1].size()));
    if (ops_wanted == 0) fail("no op expected");
    $display("%0d ops checked", ops_seen);
    checks += ops_seen;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sender";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    cycle = 0;
    reboot_active = 1'b1;
    cfg_own_mac = OWN_MAC;
    cfg_sup_da = SUP_DA;
    cfg_sup_interval = 16'd2000;
    cfg_ring_on = 1'b1;
    cfg_redbox_on = 1'b1;
    ready_percent = 100;
    host_gap_max = 20;
    host_length_max = 120;
    host_first = 1;
    host_stop = 0;
    walk_max = 4;
    for (int p = 0; p < 2; p++) begin
      ring_tdata[p]  = 8'd0;
      ring_tvalid[p] = 1'b0;
      ring_tlast[p]  = 1'b0;
      ring_tuser[p]  = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    fork
      host_driver();
      walk_responder();
    join_none

    // Configuration of each test
    case (test_name)
      "sender": begin
        ready_percent = 85;
        host_queue.push_back(host_frame());
        test_sender(12, 3, 0);
      end
      "sender_busy_host": begin
        // The host offers frames back to back and the ingress stalls often.
        ready_percent = 60;
        host_gap_max = 0;
        walk_max = 6;
        host_queue.push_back(host_frame());
        test_sender(10, 2, 0);
      end
      "sender_modes": begin
        ready_percent = 90;
        host_queue.push_back(host_frame());
        test_sender(14, 4, 1);
      end
      "sender_back_to_back": begin
        // An interval of one tick is shorter than a round with proxies.
        ready_percent = 95;
        walk_max = 8;
        host_queue.push_back(host_frame());
        test_sender(12, 1, 0);
      end
      "sender_short_host": begin
        // Short host frames back to back against a slow ingress put a frame boundary next to
        // almost every round start.
        ready_percent = 40;
        host_gap_max = 0;
        host_length_max = 3;
        walk_max = 2;
        host_queue.push_back(host_frame());
        test_sender(40, 1, 0);
      end
      "sender_registers": begin
        // MAC_LO, MAC_HI and SUP_DA change while frames are built.
        ready_percent = 70;
        walk_max = 6;
        registers_change = 1;
        host_queue.push_back(host_frame());
        fork
          register_writer();
        join_none
        test_sender(12, 2, 0);
        registers_change = 0;
      end
      "receiver": test_receiver(8);
      default: fail("unknown test");
    endcase

    if (checks == 0) fail("nothing was checked");
    if (!failed) $display("TEST PASSED %s", test_name);
    running = 1'b0;
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
