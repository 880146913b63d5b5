// Ring-scale and duplicate-discard corner testbench of the RedBox.
`include "crs_defs.vh"

module crs_tb_ring;

  import crs_pcap_pkg::*;

  typedef byte unsigned bytes_t[$];

  // The bench keeps its own state with blocking assignments and int indices.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam int NODES = 64;
  localparam int READY_LINE = 0;
  localparam int QUIET_CYCLES = 3000;

  // ADDRESSES
  localparam bit [47:0] MCAST = 48'h01_0C_CD_01_00_01;
  localparam bit [47:0] UNKNOWN = 48'h0E_00_00_00_00_01;
  localparam bit [15:0] ETYPE_TEST = 16'h88B5;
  localparam bit [15:0] ETYPE_IPV4 = 16'h0800;

  `include "crs_tb_harness.svh"

  // RING SIGNALS
  logic [7:0] ring_in_tdata  [2];
  logic       ring_in_tvalid [2];
  logic       ring_in_tready [2];
  logic       ring_in_tlast  [2];
  logic       ring_in_tuser  [2];
  logic       ring_out_tvalid[2];
  logic       ring_out_tready[2];

  // RING OR DIRECT DRIVE
  // The ring takes the ring outputs from reset on, so that it sees the reset
  // marker. Its inputs are switched in only after the direct sources have
  // delivered the frame that every input discards after reset.
  bit         ring_out;
  bit         ring_in;

  initial begin
    ring_out = 0;
    ring_in  = 0;
  end

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      in_tdata[p]    = src_tdata[p];
      in_tvalid[p]   = src_tvalid[p];
      in_tlast[p]    = src_tlast[p];
      in_tuser[p]    = src_tuser[p];
      src_tready[p]  = in_tready[p];
      sink_tvalid[p] = out_tvalid[p];
      out_tready[p]  = sink_tready[p];
    end
    for (int p = 0; p < 2; p++) begin
      ring_in_tready[p]  = in_tready[p] && ring_in;
      ring_out_tvalid[p] = out_tvalid[p] && ring_out;
      if (ring_in) begin
        in_tdata[p]   = ring_in_tdata[p];
        in_tvalid[p]  = ring_in_tvalid[p];
        in_tlast[p]   = ring_in_tlast[p];
        in_tuser[p]   = ring_in_tuser[p];
        src_tready[p] = 1'b0;
      end
      if (ring_out) begin
        sink_tvalid[p] = 1'b0;
        out_tready[p]  = ring_out_tready[p];
      end
    end
  end

  // RING MODEL
  crs_hsr_ring #(
      .NODES(NODES)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ring_a_tdata (ring_in_tdata[0]),
      .s_ring_a_tvalid(ring_in_tvalid[0]),
      .s_ring_a_tready(ring_in_tready[0]),
      .s_ring_a_tlast (ring_in_tlast[0]),
      .s_ring_a_tuser (ring_in_tuser[0]),
      .s_ring_b_tdata (ring_in_tdata[1]),
      .s_ring_b_tvalid(ring_in_tvalid[1]),
      .s_ring_b_tready(ring_in_tready[1]),
      .s_ring_b_tlast (ring_in_tlast[1]),
      .s_ring_b_tuser (ring_in_tuser[1]),
      .m_ring_a_tdata (out_tdata[0]),
      .m_ring_a_tvalid(ring_out_tvalid[0]),
      .m_ring_a_tready(ring_out_tready[0]),
      .m_ring_a_tlast (out_tlast[0]),
      .m_ring_a_tuser (out_tuser[0]),
      .m_ring_b_tdata (out_tdata[1]),
      .m_ring_b_tvalid(ring_out_tvalid[1]),
      .m_ring_b_tready(ring_out_tready[1]),
      .m_ring_b_tlast (out_tlast[1]),
      .m_ring_b_tuser (out_tuser[1])
  );

  // PORT MONITORS
  // Every frame accepted at an input or sent by an output is logged as seen
  // at the block's pins. The first input frame after reset and the reset
  // marker of each output are left out, as the block discards or sends them.
  typedef struct {
    bytes_t data;
    bit     bad;
    longint first_cycle;
    longint header_cycle;
    longint end_cycle;
  } frame_t;

  frame_t in_log    [4] [$];
  frame_t out_log   [4] [$];
  bytes_t in_bytes  [4];
  bytes_t out_bytes [4];
  longint in_first  [4];
  longint in_header [4];
  longint out_first [4];
  bit     in_skip   [4];
  bit     out_marker[4];

  always @(posedge clk) begin
    frame_t frame;
    for (int p = 0; p < 4; p++) begin
      if (!rst_n) begin
        in_bytes[p].delete();
        out_bytes[p].delete();
        in_skip[p]    = 1;
        out_marker[p] = 1;
      end else begin
        if (in_tvalid[p] && in_tready[p]) begin
          last_activity = cycle;
          if (in_bytes[p].size() == 0) in_first[p] = cycle;
          in_bytes[p].push_back(in_tdata[p]);
          if (in_bytes[p].size() == `CRS_PARSE_BYTES) in_header[p] = cycle;
          if (in_tlast[p]) begin
            if (!in_skip[p]) begin
              frame.data = in_bytes[p];
              frame.bad = in_tuser[p];
              frame.first_cycle = in_first[p];
              frame.header_cycle = in_header[p];
              frame.end_cycle = cycle;
              in_log[p].push_back(frame);
            end
            in_skip[p] = 0;
            in_bytes[p].delete();
          end
        end
        if (out_tvalid[p] && out_tready[p]) begin
          last_activity = cycle;
          if (out_marker[p]) begin
            if (out_tlast[p]) out_marker[p] = 0;
          end else begin
            if (out_bytes[p].size() == 0) out_first[p] = cycle;
            out_bytes[p].push_back(out_tdata[p]);
            if (out_tlast[p]) begin
              frame.data = out_bytes[p];
              frame.bad = out_tuser[p];
              frame.first_cycle = out_first[p];
              frame.header_cycle = out_first[p];
              frame.end_cycle = cycle;
              out_log[p].push_back(frame);
              out_bytes[p].delete();
            end
          end
        end
      end
    end
  end

  // Waits until the sources and the ring are empty and nothing has moved for a while
  task automatic drain(int quiet = QUIET_CYCLES);
    // A frame can be out on the ring for longer than the quiet time, so both must hold at once
    phase = "draining the sources, the ring and the outputs";
    do
      @(posedge clk);
    while (!sources_idle() || (ring_in && !u_ring.idle()) ||
           cycle - last_activity < longint'(quiet));
  endtask

  // FRAME FIELDS
  function automatic bit [47:0] mac_at(bytes_t data, int offset);
    /*verilator no_inline_task*/
    bit [47:0] mac;
    for (int i = 0; i < 6; i++) mac = {mac[39:0], data[offset+i]};
    return mac;
  endfunction

  function automatic bit [15:0] word_at(bytes_t data, int offset);
    /*verilator no_inline_task*/
    return {data[offset], data[offset+1]};
  endfunction

  // Offset of the HSR EtherType, or -1 without a tag
  function automatic int tag_at(bytes_t data);
    /*verilator no_inline_task*/
    int offset;
    if (data.size() < `CRS_PARSE_BYTES) return -1;
    offset = word_at(data, 12) == `CRS_ETYPE_VLAN ? 16 : 12;
    return word_at(data, offset) == `CRS_ETYPE_HSR ? offset : -1;
  endfunction

  function automatic bit [63:0] source_key(bytes_t data);
    /*verilator no_inline_task*/
    int offset;
    offset = tag_at(data);
    return {mac_at(data, 6), offset < 0 ? 16'd0 : word_at(data, offset + 4)};
  endfunction

  // Test frames carry a 32-bit identity in payload bytes 4 to 7, after any tag
  function automatic int frame_id(bytes_t data);
    /*verilator no_inline_task*/
    int offset;
    offset = word_at(data, 12) == `CRS_ETYPE_VLAN ? 16 : 12;
    if (word_at(data, offset) == `CRS_ETYPE_HSR) offset += 6;
    offset += 2 + 4;
    if (data.size() < offset + 4) return -1;
    return int'({data[offset], data[offset+1], data[offset+2], data[offset+3]});
  endfunction

  // The frame as the interlink or host gets it: tag removed, padded to 60
  function automatic bytes_t delivered_form(bytes_t data);
    /*verilator no_inline_task*/
    bytes_t result;
    int offset;
    offset = tag_at(data);
    foreach (data[i]) if (offset < 0 || i < offset || i >= offset + 6) result.push_back(data[i]);
    while (result.size() < `CRS_MIN_FRAME_BYTES) result.push_back(8'h00);
    return result;
  endfunction

  function automatic longint unsigned hash_of(bytes_t data);
    /*verilator no_inline_task*/
    longint unsigned hash;
    hash = 64'hCBF29CE484222325;
    foreach (data[i]) hash = (hash ^ 64'(data[i])) * 64'h00000100000001B3;
    return hash;
  endfunction

  // FRAME BUILDING
  // A frame of exactly length bytes. IPv4 frames carry their total length so
  // that the interlink predicts it.
  function automatic bytes_t build_frame(bit [47:0] da, bit [47:0] sa, int length, int id,
                                         bit tag = 0, bit lanid = 0, bit [15:0] seq = 0,
                                         bit [15:0] etype = ETYPE_TEST, bit vlan = 0);
    /*verilator no_inline_task*/
    bytes_t data;
    int header;
    int payload_at;
    bit [15:0] path;
    header = vlan ? 18 : 14;
    for (int i = 5; i >= 0; i--) data.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) data.push_back(sa[8*i+:8]);
    if (vlan) begin
      data.push_back(8'h81);
      data.push_back(8'h00);
      data.push_back(8'hA0);
      data.push_back(8'h64);
    end
    if (tag) begin
      path = {NET_ID, lanid, 12'(length - header)};
      data.push_back(8'h89);
      data.push_back(8'h2F);
      data.push_back(path[15:8]);
      data.push_back(path[7:0]);
      data.push_back(seq[15:8]);
      data.push_back(seq[7:0]);
    end
    data.push_back(etype[15:8]);
    data.push_back(etype[7:0]);
    payload_at = data.size();
    while (data.size() < length) data.push_back(8'($urandom));
    if (etype == ETYPE_IPV4) begin
      data[payload_at]   = 8'h45;
      data[payload_at+1] = 8'h00;
      data[payload_at+2] = 8'((length - header) >> 8);
      data[payload_at+3] = 8'(length - header);
    end
    for (int i = 0; i < 4; i++) data[payload_at+4+i] = 8'(id >> (8 * (3 - i)));
    return data;
  endfunction

  // The copy of a ring frame that travels the other way
  function automatic bytes_t twin_of(bytes_t data);
    /*verilator no_inline_task*/
    bytes_t copy;
    int offset;
    copy = data;
    offset = tag_at(copy);
    copy[offset+2] = copy[offset+2] ^ 8'h10;
    return copy;
  endfunction

  // COUNTERS
  bit [31:0] counter[`CRS_EV_N];
  bit [31:0] hist_stash;

  task automatic read_counters();
    for (int n = 0; n < `CRS_EV_N; n++) reg_read(12'(`CRS_REG_COUNTER + 4 * n), counter[n]);
    reg_read(`CRS_REG_HIST_STASH, hist_stash);
  endtask

  function automatic int port_counter(int port, int event_index);
    return int'(counter[`CRS_EV_IN_BASE(port)+event_index]);
  endfunction

  function automatic int out_counter(int port, int event_index);
    return int'(counter[`CRS_EV_OUT_BASE(port)+event_index]);
  endfunction

  function automatic int global_counter(int event_index);
    return int'(counter[`CRS_EV_GLOBAL_BASE+event_index]);
  endfunction

  function automatic void expect_counter(string name, int seen, int expected);
    if (seen != expected) fail($sformatf("%s = %0d, %0d expected", name, seen, expected));
  endfunction

  // BRING-UP
  // Each input gets a short frame to discard while the ring is still switched
  // out. The reboot interval is ended at once. The tick is set to its longest
  // period, so that no supervision round starts in these runs, because the ring
  // checks have no supervision frames from the block in their expectations.
  task automatic bring_up(bit with_ring);
    bit [31:0] status;
    ring_out = with_ring;
    rst_n <= 1'b0;
    source_rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    for (int p = 0; p < 4; p++) send(p, build_frame(MCAST, OWN_MAC, 16, 0));
    @(posedge clk);
    rst_n <= 1'b1;
    source_rst_n <= 1'b1;
    reg_write(`CRS_REG_MAC_LO, OWN_MAC[31:0]);
    reg_write(`CRS_REG_MAC_HI, {16'd0, OWN_MAC[47:32]});
    reg_write(`CRS_REG_NET_ID, {29'd0, NET_ID});
    reg_write(`CRS_REG_TICK, 32'hFFFF_FFFF);
    reg_write(`CRS_REG_REBOOT, 32'd0);
    do begin
      reg_read(`CRS_REG_STATUS, status);
      if (cycle > 200000) begin
        fail($sformatf("STATUS stuck at 0x%0h", status));
        break;
      end
    end while (status[1:0] != 2'b01);
    do @(posedge clk); while (!sources_idle());
    wait_cycles(200);
    ring_in = with_ring;
    u_ring.set_net_id(NET_ID);
  endtask

  // COMMON END CHECKS
  function automatic void check_sinks();
    for (int p = 0; p < 4; p++) begin
      case (p)
        0: if (g_port[0].u_sink.protocol_errors != 0) fail(g_port[0].u_sink.first_protocol_error);
        1: if (g_port[1].u_sink.protocol_errors != 0) fail(g_port[1].u_sink.first_protocol_error);
        2: if (g_port[2].u_sink.protocol_errors != 0) fail(g_port[2].u_sink.first_protocol_error);
        default:
        if (g_port[3].u_sink.protocol_errors != 0) fail(g_port[3].u_sink.first_protocol_error);
      endcase
    end
    if (u_axil.response_errors != 0) fail(u_axil.first_response_error);
  endfunction

  function automatic void report_counters();
    string names[16];
    names = '{
        "RX_FRAMES",
        "RX_BAD_FCS",
        "RX_SIZE_ERR",
        "RX_RUNT",
        "RX_TRUNC",
        "RX_BAD_PATH",
        "RX_UNTAGGED",
        "-",
        "RX_OWN",
        "DUP_FWD",
        "DUP_INTER",
        "DUP_HOST",
        "MODE_DROP",
        "SA_DROP",
        "LOCAL_DROP",
        "REBOOT_DROP"
    };
    for (int k = 0; k < 16; k++)
    if (names[k] != "-")
      $display(
          "COUNTER %-12s A %0d B %0d inter %0d host %0d",
          names[k],
          port_counter(
              0, k
          ),
          port_counter(
              1, k
          ),
          port_counter(
              2, k
          ),
          port_counter(
              3, k
          )
      );
    $display("COUNTER TX_FRAMES A %0d B %0d inter %0d host %0d", out_counter(0, 0), out_counter(
             1, 0), out_counter(2, 0), out_counter(3, 0));
    $display("COUNTER TX_ERR A %0d B %0d inter %0d host %0d", out_counter(0, 1), out_counter(1, 1),
             out_counter(2, 1), out_counter(3, 1));
    $display("COUNTER DROP_NORMAL A %0d B %0d inter %0d host %0d", out_counter(0, 3), out_counter(
             1, 3), out_counter(2, 3), out_counter(3, 3));
    $display("COUNTER BEHIND %0d TWIN_LOSS %0d STASH_OVF %0d NODE_REFUSED %0d PROXY_REFUSED %0d",
             global_counter(0), global_counter(1), global_counter(2), global_counter(3),
             global_counter(4));
  endfunction

  `include "crs_firmware.svh"
  `include "crs_tb_scale.svh"
  `include "crs_tb_ring_tables.svh"
  `include "crs_tb_ring_placement.svh"

  // TEST SELECTION
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "twins_offset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 6000000;
    void'($urandom(seed));
    failures = 0;
    $display("test %s seed %0d", test_name, seed);
    phase = "test";
    if (is_ring_table_test(test_name)) run_ring_table_test(test_name);
    else if (is_ring_placement_test(test_name)) run_ring_placement_test(test_name);
    else run_scale_test(test_name);
    check_sinks();
    $display("cycles %0d", cycle);
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %s", test_name, first_failure);
    $finish(0);
  end

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on BLKSEQ */

endmodule
