// Behavioral HSR ring of NODES nodes closed through the block's ring ports.
//
// PORTS (named as the block's ports, connect by name)
//   clk, rst_n                          block clock and reset (the ring itself never resets)
//   s_ring_a_*, s_ring_b_*              driven by the ring into the block, line rate
//   m_ring_a_*, m_ring_b_*              taken from the block, tready three cycles in eight
//
// TASKS AND FUNCTIONS
//   set_node_mac(node, mac)             default 02:4E:00:00:00:<node+1>
//   add_proxy(node, mac)                a device behind node (the node acts as its RedBox)
//   set_link(link, direction, delay, loss_ppm, corrupt_ppm)
//   set_all_links(delay, loss_ppm, corrupt_ppm)
//                                       link k joins node k-1 and node k, link 0 is block A to
//                                       node 0 and link NODES is node NODES-1 to block B;
//                                       direction 0 runs from A toward B, 1 from B toward A
//   set_net_id(net_id), set_sup_da(last byte)
//   set_forget(cycles)                  how long a node remembers a sender and sequence
//   add_target(da)                      destinations of send_random besides nodes and multicast
//   send_frame(node, proxy, da, length, tci)
//                                       proxy -1 sends from the node itself, a TCI adds a VLAN tag
//   send_supervision(node)              one for the node and one per proxy
//   send_random(count)                  random senders, destinations and lengths
//   open_pcaps(folder), close_pcaps()   m_ring_a.pcap, m_ring_b.pcap, *.err.pcap for tuser frames
//   idle()                              nothing in flight or queued toward the block
//   check_final()                       end-of-test checks, adds to errors
//   errors, first_error                 checks failed so far and the first reason
//
// CHECKS
//   Every frame must carry a payload that is unique in the test. A frame is its bytes without
//   the HSR tag, so the A and B copies are one frame.
//   - each ring node delivers a frame at most once, and at least once if a copy reached it intact
//   - no node meets two frames with one sender and sequence within the forget time
//   - the block sends a ring node's frame at most once over A and B together, and a frame of its
//     own at most once per port, with a valid tag, LanId of the port and NetId of set_net_id
//   - the block forwards no frame that no node sent, and the first beat after reset is the marker
module crs_hsr_ring
  import crs_rng_pkg::*;
#(
    parameter int NODES = 8
) (
    input logic clk,
    input logic rst_n,

    output logic [7:0] s_ring_a_tdata,
    output logic       s_ring_a_tvalid,
    input  logic       s_ring_a_tready,
    output logic       s_ring_a_tlast,
    output logic       s_ring_a_tuser,

    output logic [7:0] s_ring_b_tdata,
    output logic       s_ring_b_tvalid,
    input  logic       s_ring_b_tready,
    output logic       s_ring_b_tlast,
    output logic       s_ring_b_tuser,

    input  logic [7:0] m_ring_a_tdata,
    input  logic       m_ring_a_tvalid,
    output logic       m_ring_a_tready,
    input  logic       m_ring_a_tlast,
    input  logic       m_ring_a_tuser,

    input  logic [7:0] m_ring_b_tdata,
    input  logic       m_ring_b_tvalid,
    output logic       m_ring_b_tready,
    input  logic       m_ring_b_tlast,
    input  logic       m_ring_b_tuser
);

  import crs_pcap_pkg::*;

  // The ring is a model: its state changes with blocking assignments, and ints index it.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int LINKS = NODES + 1;
  localparam int STREAMS = 2 * LINKS + 1;
  localparam int TRAFFIC_STREAM = 2 * LINKS;
  localparam int CREDIT_BYTE = 8;
  localparam int CREDIT_STEP = 3;
  localparam int GAP_BYTES = 24;  // preamble, FCS and inter-frame gap
  localparam int MIN_FRAME = 60;
  localparam int MAX_FRAME = 1536;
  localparam logic [15:0] ETYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETYPE_HSR = 16'h892F;
  localparam logic [15:0] ETYPE_SUP = 16'h88FB;
  localparam logic [15:0] ETYPE_TEST = 16'h88B5;
  localparam logic [47:0] NODE_MAC_BASE = 48'h024E_0000_0000;
  localparam int PORT_A = 0;
  localparam int PORT_B = 1;

  // CONFIGURATION
  logic [47:0] node_mac[NODES];
  logic [47:0] proxies[NODES][$];
  logic [47:0] targets[$];
  int link_delay[LINKS][2];
  int link_loss[LINKS][2];  // parts per million
  int link_corrupt[LINKS][2];
  logic [2:0] net_id;
  logic [7:0] sup_da;
  logic [15:0] node_seq[NODES];
  logic [15:0] node_sup_seq[NODES];

  // RESULTS
  int errors;
  string first_error;
  int frames_sent;  // originated by ring nodes
  int copies_lost;
  int copies_corrupted;
  int deliveries;
  int duplicates_discarded;
  int own_removed;
  int block_frames_out[2];
  int block_bad_out[2];
  int block_frames_in[2];

  // COPIES IN FLIGHT
  crs_frame_q_t copy_data[int];
  bit copy_bad[int];
  int copy_link[int];
  int copy_direction[int];
  int arrivals[longint][$];
  longint link_free[LINKS][2];
  int next_copy;
  longint cycle;

  // BOOKKEEPING
  // Frames are keyed by a hash of their bytes without the tag.
  bit ring_content[longint unsigned];  // sent by a ring node or its proxy
  int intact_at[bit [71:0]];  // {content, node}
  int delivered_at[bit [71:0]];
  int block_sent[bit [65:0]];  // {content, port or 2 for both}
  bit node_seen[NODES][bit [63:0]];  // {SA, seq} delivered
  bit node_sent[NODES][2][bit [63:0]];  // {SA, seq} sent over a port
  longint unsigned key_content[NODES][bit [63:0]];  // frame first met under {SA, seq}
  longint key_cycle[NODES][bit [63:0]];
  longint forget_cycles;

  // RANDOM STREAMS
  // One per link direction and one for traffic, all under the test's seed
  crs_rng rng[STREAMS];

  function automatic int unsigned next_random(int stream);
    return rng[stream].next();
  endfunction

  function automatic bit chance(int stream, int ppm);
    return ppm > 0 && (next_random(stream) % 1000000) < ppm;
  endfunction

  function automatic string port_name(int port);
    return port != 0 ? "B" : "A";
  endfunction

  function automatic void error(string reason);
    if (errors == 0) first_error = reason;
    errors++;
    $display("crs_hsr_ring cycle %0d: %s", cycle, reason);
  endfunction

  initial begin
    int seed;
    for (int n = 0; n < NODES; n++) begin
      node_mac[n] = NODE_MAC_BASE + 48'(n + 1);
      node_seq[n] = 16'(n * 1000);
      node_sup_seq[n] = 16'd0;
    end
    for (int l = 0; l < LINKS; l++) begin
      for (int d = 0; d < 2; d++) begin
        link_delay[l][d] = 20;
        link_loss[l][d] = 0;
        link_corrupt[l][d] = 0;
        link_free[l][d] = 0;
      end
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    for (int s = 0; s < STREAMS; s++) begin
      rng[s] = new(32'h9E37_79B9 ^ (32'(seed) * 32'h85EB_CA6B) ^ (32'(s) * 32'hC2B2_AE35) | 32'h1);
      void'(rng[s].next());
    end
    net_id = 3'd0;
    sup_da = 8'h00;
    forget_cycles = 64'd133000000;  // 400 ms
    errors = 0;
    first_error = "";
    next_copy = 0;
    cycle = 0;
  end

  // CONFIGURATION CALLS
  function automatic void set_node_mac(int node, logic [47:0] mac);
    node_mac[node] = mac;
  endfunction

  function automatic void add_proxy(int node, logic [47:0] mac);
    proxies[node].push_back(mac);
  endfunction

  function automatic void set_link(int link, int direction, int delay, int loss_ppm,
                                   int corrupt_ppm);
    link_delay[link][direction] = delay < 1 ? 1 : delay;
    link_loss[link][direction] = loss_ppm;
    link_corrupt[link][direction] = corrupt_ppm;
  endfunction

  function automatic void set_all_links(int delay, int loss_ppm, int corrupt_ppm);
    for (int l = 0; l < LINKS; l++)
    for (int d = 0; d < 2; d++) set_link(l, d, delay, loss_ppm, corrupt_ppm);
  endfunction

  function automatic void set_net_id(logic [2:0] value);
    net_id = value;
  endfunction

  function automatic void set_sup_da(logic [7:0] value);
    sup_da = value;
  endfunction

  function automatic void set_forget(longint cycles);
    forget_cycles = cycles;
  endfunction

  function automatic void add_target(logic [47:0] da);
    targets.push_back(da);
  endfunction

  // FRAME FIELDS
  function automatic logic [47:0] mac_at(crs_frame_q_t data, int offset);
    logic [47:0] mac;
    for (int i = 0; i < 6; i++) mac = {mac[39:0], data[offset+i]};
    return mac;
  endfunction

  function automatic logic [15:0] word_at(crs_frame_q_t data, int offset);
    return {data[offset], data[offset+1]};
  endfunction

  // offset of the HSR EtherType, or -1 without a tag
  function automatic int tag_offset(crs_frame_q_t data);
    int offset;
    if (data.size() < 24) return -1;
    offset = word_at(data, 12) == ETYPE_VLAN ? 16 : 12;
    return word_at(data, offset) == ETYPE_HSR ? offset : -1;
  endfunction

  function automatic longint unsigned content_of(crs_frame_q_t data);
    longint unsigned hash;
    int offset;
    offset = tag_offset(data);
    hash   = 64'hCBF29CE484222325;
    foreach (data[i]) begin
      if (offset >= 0 && i >= offset && i < offset + 6) continue;
      hash = (hash ^ 64'(data[i])) * 64'h00000100000001B3;
    end
    return hash;
  endfunction

  function automatic bit is_ring_address(logic [47:0] mac);
    for (int n = 0; n < NODES; n++) begin
      if (node_mac[n] == mac) return 1;
      foreach (proxies[n][i]) if (proxies[n][i] == mac) return 1;
    end
    return 0;
  endfunction

  function automatic bit owns(int node, logic [47:0] mac);
    if (node_mac[node] == mac) return 1;
    foreach (proxies[node][i]) if (proxies[node][i] == mac) return 1;
    return 0;
  endfunction

  // LINKS
  // A copy leaves over a link when the link is free, and arrives after its wire time and delay.
  function automatic void transmit(int link, int direction, crs_frame_q_t data, bit bad);
    int           id;
    int           wire_cycles;
    longint       start;
    longint       due;
    crs_frame_q_t damaged;

    if (chance(link * 2 + direction, link_loss[link][direction])) begin
      copies_lost++;
      return;
    end
    damaged = data;
    if (chance(link * 2 + direction, link_corrupt[link][direction])) begin
      damaged[next_random(
          link*2+direction
      )%damaged.size()] ^= 8'(1 << (next_random(
          link * 2 + direction
      ) % 8));
      bad = 1;
      copies_corrupted++;
    end

    wire_cycles = ((data.size() + GAP_BYTES) * CREDIT_BYTE + CREDIT_STEP - 1) / CREDIT_STEP;
    start = link_free[link][direction] > cycle ? link_free[link][direction] : cycle;
    link_free[link][direction] = start + longint'(wire_cycles);
    due = start + longint'(wire_cycles) + longint'(link_delay[link][direction]);

    id = next_copy++;
    copy_data[id] = damaged;
    copy_bad[id] = bad;
    copy_link[id] = link;
    copy_direction[id] = direction;
    arrivals[due].push_back(id);
  endfunction

  // out of a node's port: port B feeds the link toward higher numbers, port A the lower ones
  function automatic void node_out(int node, int port, crs_frame_q_t data);
    if (port == PORT_B) transmit(node + 1, 0, data, 0);
    else transmit(node, 1, data, 0);
  endfunction

  // NODE
  function automatic void node_receive(int node, int port, crs_frame_q_t data, bit bad);
    int                     offset;
    logic            [47:0] da;
    logic            [47:0] sa;
    logic            [63:0] key;
    longint unsigned        content;
    bit                     addressed;
    bit                     unicast_here;

    if (bad) return;  // the MAC drops it
    offset = tag_offset(data);
    if (offset < 0) return;  // a ring node neither forwards nor delivers untagged frames
    da  = mac_at(data, 0);
    sa  = mac_at(data, 6);
    key = {sa, word_at(data, offset + 4)};
    if (owns(node, sa)) begin
      own_removed++;
      return;
    end

    content = content_of(data);
    if (!remember(node, key, content))
      error($sformatf("node %0d met two frames from %012h with sequence %0d", node, sa, key[15:0]));
    unicast_here = owns(node, da);
    addressed = unicast_here || da[40];
    if (addressed) begin
      intact_at[{content, 8'(node)}] += 1;
      if (!node_seen[node].exists(key)) begin
        node_seen[node][key] = 1;
        delivered_at[{content, 8'(node)}] += 1;
        deliveries++;
        if (delivered_at[{content, 8'(node)}] > 1)
          error($sformatf("node %0d delivered frame %016h from %012h twice", node, content, sa));
      end else begin
        duplicates_discarded++;
      end
    end

    if (unicast_here) return;
    if (node_sent[node][1-port].exists(key)) return;
    node_sent[node][1-port][key] = 1;
    node_out(node, 1 - port, data);
  endfunction

  // A node forgets a sender and sequence after the forget time, and a new frame under a key
  // it still holds is a reused sequence number.
  function automatic bit remember(int node, logic [63:0] key, longint unsigned content);
    if (key_cycle[node].exists(key) && cycle - key_cycle[node][key] < forget_cycles)
      return key_content[node][key] == content;
    key_content[node][key] = content;
    key_cycle[node][key]   = cycle;
    if (node_seen[node].exists(key)) node_seen[node].delete(key);
    for (int p = 0; p < 2; p++) if (node_sent[node][p].exists(key)) node_sent[node][p].delete(key);
    return 1;
  endfunction

  // FRAMES FROM RING NODES
  // A TCI of zero leaves out the VLAN tag.
  function automatic crs_frame_q_t build_tagged(logic [47:0] da, logic [47:0] sa, logic [15:0] seq,
                                                int lan, logic [15:0] etype, crs_frame_q_t payload,
                                                logic [15:0] tci = 16'h0000);
    crs_frame_q_t data;
    int length;
    int path;
    for (int i = 5; i >= 0; i--) data.push_back(da[i*8+:8]);
    for (int i = 5; i >= 0; i--) data.push_back(sa[i*8+:8]);
    if (tci != 16'h0000) begin
      data.push_back(ETYPE_VLAN[15:8]);
      data.push_back(ETYPE_VLAN[7:0]);
      data.push_back(tci[15:8]);
      data.push_back(tci[7:0]);
    end
    path = data.size() + 2;
    data.push_back(ETYPE_HSR[15:8]);
    data.push_back(ETYPE_HSR[7:0]);
    data.push_back(8'h00);  // path and LSDU size, filled below
    data.push_back(8'h00);
    data.push_back(seq[15:8]);
    data.push_back(seq[7:0]);
    data.push_back(etype[15:8]);
    data.push_back(etype[7:0]);
    foreach (payload[i]) data.push_back(payload[i]);
    while (data.size() < MIN_FRAME) data.push_back(8'h00);
    length = data.size() - path;
    data[path] = {net_id, 1'(lan), 4'(length >> 8)};
    data[path+1] = 8'(length);
    return data;
  endfunction

  // Both copies leave the sender, which marks them as sent so it never forwards them.
  function automatic void originate(int node, logic [47:0] sa, crs_frame_q_t copy_a,
                                    crs_frame_q_t copy_b);
    logic [63:0] key;
    int offset;
    offset = tag_offset(copy_a);
    key = {sa, word_at(copy_a, offset + 4)};
    if (!remember(node, key, content_of(copy_a)))
      error($sformatf("node %0d reused sequence %0d", node, key[15:0]));
    node_sent[node][PORT_A][key] = 1;
    node_sent[node][PORT_B][key] = 1;
    node_seen[node][key] = 1;
    ring_content[content_of(copy_a)] = 1;
    node_out(node, PORT_A, copy_a);
    node_out(node, PORT_B, copy_b);
    frames_sent++;
  endfunction

  function automatic void send_frame(int node, int proxy, logic [47:0] da, int length,
                                     logic [15:0] tci = 16'h0000);
    crs_frame_q_t payload;
    logic [47:0] sa;
    logic [15:0] seq;
    int size;
    sa = proxy < 0 ? node_mac[node] : proxies[node][proxy];
    seq = node_seq[node];
    node_seq[node] = node_seq[node] + 16'd1;

    // unique payload: sender, sequence, running count, then filler
    size = length - 20;
    if (size < 12) size = 12;
    for (int i = 5; i >= 0; i--) payload.push_back(sa[i*8+:8]);
    payload.push_back(seq[15:8]);
    payload.push_back(seq[7:0]);
    for (int i = 3; i >= 0; i--) payload.push_back(8'(frames_sent >> (i * 8)));
    while (payload.size() < size) payload.push_back(8'(next_random(TRAFFIC_STREAM)));

    originate(node, sa, build_tagged(da, sa, seq, PORT_A, ETYPE_TEST, payload, tci), build_tagged(
              da, sa, seq, PORT_B, ETYPE_TEST, payload, tci));
  endfunction

  function automatic void send_one_supervision(int node, logic [47:0] member, bit proxy);
    crs_frame_q_t payload;
    logic [47:0] da;
    logic [15:0] seq;
    da = {40'h01154E0001, sup_da};
    seq = node_seq[node];
    node_seq[node] = node_seq[node] + 16'd1;
    payload.push_back(8'h00);  // SupPath 0, SupVersion 1
    payload.push_back(8'h01);
    payload.push_back(node_sup_seq[node][15:8]);
    payload.push_back(node_sup_seq[node][7:0]);
    node_sup_seq[node] = node_sup_seq[node] + 16'd1;
    payload.push_back(8'd23);
    payload.push_back(8'd6);
    for (int i = 5; i >= 0; i--) payload.push_back(member[i*8+:8]);
    if (proxy) begin
      payload.push_back(8'd30);
      payload.push_back(8'd6);
      for (int i = 5; i >= 0; i--) payload.push_back(node_mac[node][i*8+:8]);
    end
    payload.push_back(8'd0);
    payload.push_back(8'd0);
    while (payload.size() < MIN_FRAME - 14) payload.push_back(8'h00);
    originate(node, node_mac[node], build_tagged(da, node_mac[node], seq, PORT_A, ETYPE_SUP, payload
              ), build_tagged(da, node_mac[node], seq, PORT_B, ETYPE_SUP, payload));
  endfunction

  function automatic void send_supervision(int node);
    send_one_supervision(node, node_mac[node], 0);
    foreach (proxies[node][i]) send_one_supervision(node, proxies[node][i], 1);
  endfunction

  function automatic void send_random(int count);
    int node;
    int proxy;
    int pick;
    logic [47:0] da;
    for (int n = 0; n < count; n++) begin
      node = next_random(TRAFFIC_STREAM) % NODES;
      proxy = proxies[node].size() != 0 && next_random(TRAFFIC_STREAM) % 2 == 0 ?
          int'(next_random(TRAFFIC_STREAM) % proxies[node].size()) : -1;
      pick = next_random(TRAFFIC_STREAM) % 8;
      if (pick < 4 && targets.size() != 0) da = targets[next_random(TRAFFIC_STREAM)%targets.size()];
      else if (pick < 6) da = node_mac[next_random(TRAFFIC_STREAM)%NODES];
      else if (pick == 6) da = 48'h010C_CD01_0001;
      else da = 48'hFFFF_FFFF_FFFF;
      send_frame(node, proxy, da, MIN_FRAME + int'(next_random(TRAFFIC_STREAM) % 200), next_random(
                 TRAFFIC_STREAM) % 4 == 0 ? 16'hA064 : 16'h0000);
    end
  endfunction

  // FRAMES FROM THE BLOCK
  function automatic void check_block_frame(int port, crs_frame_q_t data);
    int                     offset;
    logic            [15:0] path;
    logic            [47:0] sa;
    longint unsigned        content;
    bit                     from_ring;
    int                     lsdu;

    offset = tag_offset(data);
    if (data.size() < MIN_FRAME || data.size() > MAX_FRAME + 6) begin
      error($sformatf("block sent a frame of %0d bytes on ring %s", data.size(), port_name(port)));
      return;
    end
    if (offset < 0) begin
      error($sformatf("block sent an untagged frame on ring %s", port_name(port)));
      return;
    end
    path = word_at(data, offset + 2);
    lsdu = data.size() - offset - 2;
    if (int'(path[11:0]) != lsdu)
      error($sformatf(
            "block sent LSDU size %0d for %0d on ring %s", path[11:0], lsdu, port_name(port)));

    sa = mac_at(data, 6);
    content = content_of(data);
    from_ring = is_ring_address(sa);
    if (from_ring) begin
      if (!ring_content.exists(content))
        error($sformatf("block forwarded a frame from %012h that no node sent", sa));
      block_sent[{content, 2'd2}] += 1;
      if (block_sent[{content, 2'd2}] > 1)
        error($sformatf("block forwarded frame %016h from %012h twice", content, sa));
    end else begin
      if (path[12] != 1'(port) || path[15:13] != net_id)
        error($sformatf(
              "block frame from %012h on ring %s has NetId %0d LanId %0d",
              sa,
              port_name(
                  port
              ),
              path[15:13],
              path[12]
              ));
      block_sent[{content, 2'(port)}] += 1;
      if (block_sent[{content, 2'(port)}] > 1)
        error($sformatf(
              "block sent its frame %016h from %012h twice on ring %s", content, sa, port_name(port)
              ));
    end
  endfunction

  // PCAPS
  int    pcap_fd[2];
  int    pcap_err_fd[2];
  string pcap_folder;

  function automatic void open_pcaps(string folder);
    pcap_folder = folder;
    pcap_fd[0]  = pcap_create({folder, "/m_ring_a.pcap"});
    pcap_fd[1]  = pcap_create({folder, "/m_ring_b.pcap"});
    if (pcap_fd[0] == 0 || pcap_fd[1] == 0) error({"cannot write pcaps in ", folder});
  endfunction

  function automatic void close_pcaps();
    for (int p = 0; p < 2; p++) begin
      if (pcap_fd[p] != 0) pcap_close(pcap_fd[p]);
      if (pcap_err_fd[p] != 0) pcap_close(pcap_err_fd[p]);
      pcap_fd[p] = 0;
      pcap_err_fd[p] = 0;
    end
  endfunction

  function automatic void log_frame(int port, crs_frame_q_t data, bit bad);
    longint unsigned time_ns;
    time_ns = 64'(cycle) * 3;
    if (pcap_folder == "") return;
    if (!bad) begin
      if (pcap_fd[port] != 0) pcap_put(pcap_fd[port], data, time_ns);
    end else begin
      if (pcap_err_fd[port] == 0)
        pcap_err_fd[port] = pcap_create(
            {pcap_folder, port != 0 ? "/m_ring_b.err.pcap" : "/m_ring_a.err.pcap"}
        );
      if (pcap_err_fd[port] != 0) pcap_put(pcap_err_fd[port], data, time_ns);
    end
  endfunction

  // SINKS FROM THE BLOCK
  crs_frame_q_t sink_data  [2];
  int           sink_credit[2];
  bit           sink_marker[2];  // the next tlast beat ends the reset marker

  function automatic void sink_beat(int port, logic [7:0] data, logic last, logic user);
    if (sink_marker[port]) begin
      if (sink_data[port].size() == 0 && !(last && user && data == 8'h00))
        error($sformatf("ring %s: first beat after reset is not the marker", port_name(port)));
      sink_data[port].push_back(data);
      if (last) begin
        sink_marker[port] = 0;
        sink_data[port].delete();
      end
      return;
    end
    sink_data[port].push_back(data);
    if (!last) return;
    log_frame(port, sink_data[port], user);
    if (user) begin
      block_bad_out[port]++;
    end else begin
      block_frames_out[port]++;
      check_block_frame(port, sink_data[port]);
      if (port == PORT_A) transmit(0, 0, sink_data[port], 0);
      else transmit(NODES, 1, sink_data[port], 0);
    end
    sink_data[port].delete();
  endfunction

  // SOURCES INTO THE BLOCK
  int   source_queue [2] [$];
  int   source_copy  [2];
  int   source_index [2];
  int   source_credit[2];
  bit   source_busy  [2];
  logic source_valid [2];

  function automatic void source_step(int port, bit accepted);
    crs_frame_q_t data;
    if (accepted) begin
      source_index[port]++;
      source_credit[port] -= CREDIT_BYTE;
      if (source_index[port] == copy_data[source_copy[port]].size()) begin
        source_credit[port] -= GAP_BYTES * CREDIT_BYTE;
        copy_data.delete(source_copy[port]);
        copy_bad.delete(source_copy[port]);
        source_busy[port] = 0;
        block_frames_in[port]++;
      end
    end
    source_credit[port] += CREDIT_STEP;
    if (!source_busy[port] && source_credit[port] > CREDIT_BYTE) source_credit[port] = CREDIT_BYTE;

    if (source_valid[port] && !accepted) return;  // the beat stays until taken
    if (!source_busy[port] && source_queue[port].size() != 0 && source_credit[port] >= CREDIT_BYTE)
    begin
      source_copy[port]  = source_queue[port].pop_front();
      source_index[port] = 0;
      source_busy[port]  = 1;
    end
    source_valid[port] = source_busy[port] && source_credit[port] >= CREDIT_BYTE;
    if (source_valid[port]) begin
      data = copy_data[source_copy[port]];
      drive_source(port, data[source_index[port]], source_index[port] == data.size() - 1,
                   source_index[port] == data.size() - 1 && copy_bad[source_copy[port]]);
    end else begin
      drive_source(port, 8'h00, 1'b0, 1'b0);
    end
  endfunction

  function automatic void drive_source(int port, logic [7:0] data, logic last, logic user);
    if (port == PORT_A) begin
      s_ring_a_tvalid <= source_valid[port];
      s_ring_a_tdata  <= data;
      s_ring_a_tlast  <= last;
      s_ring_a_tuser  <= user;
    end else begin
      s_ring_b_tvalid <= source_valid[port];
      s_ring_b_tdata  <= data;
      s_ring_b_tlast  <= last;
      s_ring_b_tuser  <= user;
    end
  endfunction

  // ARRIVALS
  function automatic void arrive(int id);
    int link;
    int direction;
    link = copy_link[id];
    direction = copy_direction[id];
    copy_link.delete(id);
    copy_direction.delete(id);
    if (direction == 0 && link == NODES) begin
      source_queue[PORT_B].push_back(id);
      return;
    end
    if (direction == 1 && link == 0) begin
      source_queue[PORT_A].push_back(id);
      return;
    end
    node_receive(direction == 0 ? link : link - 1, direction == 0 ? PORT_A : PORT_B, copy_data[id],
                 copy_bad[id]);
    copy_data.delete(id);
    copy_bad.delete(id);
  endfunction

  // CLOCKED PART
  initial begin
    s_ring_a_tvalid = 1'b0;
    s_ring_a_tdata  = 8'h00;
    s_ring_a_tlast  = 1'b0;
    s_ring_a_tuser  = 1'b0;
    s_ring_b_tvalid = 1'b0;
    s_ring_b_tdata  = 8'h00;
    s_ring_b_tlast  = 1'b0;
    s_ring_b_tuser  = 1'b0;
    m_ring_a_tready = 1'b0;
    m_ring_b_tready = 1'b0;
    for (int p = 0; p < 2; p++) begin
      source_credit[p] = CREDIT_BYTE;
      source_busy[p] = 0;
      source_valid[p] = 0;
      sink_credit[p] = CREDIT_BYTE;
      sink_marker[p] = 1;
      pcap_fd[p] = 0;
      pcap_err_fd[p] = 0;
    end
    pcap_folder = "";
  end

  always @(posedge clk) begin
    bit   accepted;
    logic ready;

    // sinks, with the gap of a MAC after each frame
    for (int p = 0; p < 2; p++) begin
      if (p == PORT_A) accepted = m_ring_a_tvalid && m_ring_a_tready;
      else accepted = m_ring_b_tvalid && m_ring_b_tready;
      if (!rst_n) begin
        sink_marker[p] = 1;
        sink_data[p].delete();
      end else if (accepted) begin
        if (p == PORT_A) sink_beat(p, m_ring_a_tdata, m_ring_a_tlast, m_ring_a_tuser);
        else sink_beat(p, m_ring_b_tdata, m_ring_b_tlast, m_ring_b_tuser);
        sink_credit[p] -= CREDIT_BYTE;
        if (p == PORT_A ? m_ring_a_tlast : m_ring_b_tlast)
          sink_credit[p] -= GAP_BYTES * CREDIT_BYTE;
      end
      sink_credit[p] += CREDIT_STEP;
      if (sink_data[p].size() == 0 && sink_credit[p] > CREDIT_BYTE) sink_credit[p] = CREDIT_BYTE;
      ready = sink_credit[p] >= CREDIT_BYTE;
      if (p == PORT_A) m_ring_a_tready <= ready;
      else m_ring_b_tready <= ready;
    end

    // copies due this cycle
    if (arrivals.exists(cycle)) begin
      foreach (arrivals[cycle][i]) arrive(arrivals[cycle][i]);
      arrivals.delete(cycle);
    end

    // sources
    source_step(PORT_A, s_ring_a_tvalid && s_ring_a_tready);
    source_step(PORT_B, s_ring_b_tvalid && s_ring_b_tready);

    cycle++;
  end

  // QUERIES
  function automatic bit idle();
    return arrivals.size() == 0 && source_queue[0].size() == 0 && source_queue[1].size() == 0 &&
        !source_busy[0] && !source_busy[1];
  endfunction

  // Every frame that reached an addressed node intact was delivered there.
  function automatic void check_final();
    int missed;
    missed = 0;
    foreach (intact_at[key]) begin
      if (!delivered_at.exists(key) || delivered_at[key] == 0) begin
        if (missed == 0)
          error($sformatf(
                "node %0d never delivered frame %016h that reached it intact", key[7:0], key[71:8]
                ));
        missed++;
      end
    end
    if (missed > 1)
      error($sformatf("%0d frames reached a node intact and were not delivered", missed));
    $display("crs_hsr_ring: %0d frames sent, %0d deliveries, %0d duplicates, %0d own removed",
             frames_sent, deliveries, duplicates_discarded, own_removed);
    $display(
        "crs_hsr_ring: %0d lost, %0d corrupted, in A %0d B %0d, out A %0d B %0d, bad A %0d B %0d",
        copies_lost, copies_corrupted, block_frames_in[0], block_frames_in[1], block_frames_out[0],
        block_frames_out[1], block_bad_out[0], block_bad_out[1]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
