// SHARED ADDRESSES AND LIMITS
localparam int PROXIES_PER_NODE = 11;  // 64 nodes and 704 proxies are 768 sources
localparam bit [47:0] RING_PROXY_BASE = 48'h02_60_00_00_00_00;
localparam bit [47:0] LOCAL_PROXY_BASE = 48'h0C_00_00_00_00_00;
localparam int RACE_CYCLES = 8;  // twins whose headers are this close may be decided either way
localparam int CLEAR_SLACK = 24;  // end-of-frame op issue after tlast

int id_good[4][int];
int id_bad[4][int];

function automatic bit [47:0] ring_proxy_mac(int node, int index);
  return RING_PROXY_BASE | 48'(node << 8) | 48'(index);
endfunction

function automatic bit [47:0] local_proxy_mac(int index);
  return LOCAL_PROXY_BASE | 48'(index);
endfunction

function automatic int wire_cycles(int length);
  return ((length + 24) * 8 + 2) / 3;
endfunction

// OUTPUT TALLY BY FRAME IDENTITY
function automatic void tally_outputs();
  int id;
  for (int p = 0; p < 4; p++) begin
    id_good[p].delete();
    id_bad[p].delete();
    foreach (out_log[p][f]) begin
      id = frame_id(out_log[p][f].data);
      if (out_log[p][f].bad) id_bad[p][id] = id_bad[p].exists(id) ? id_bad[p][id] + 1 : 1;
      else id_good[p][id] = id_good[p].exists(id) ? id_good[p][id] + 1 : 1;
    end
    foreach (id_good[p][i])
    if (id_good[p][i] > 1)
      fail($sformatf("output %0d sent frame %0d %0d times", p, i, id_good[p][i]));
    foreach (id_bad[p][i])
    if (id_bad[p][i] > 1)
      fail($sformatf("output %0d sent frame %0d marked bad %0d times", p, i, id_bad[p][i]));
  end
endfunction

function automatic int good_count(int port, int id);
  return id_good[port].exists(id) ? id_good[port][id] : 0;
endfunction

// Good copies expected at the interlink, the host, and forwarded over A and B together
function automatic void expect_delivery(int id, int inter, int host, int forward);
  if (good_count(PORT_INTER, id) != inter)
    fail($sformatf(
         "frame %0d reached the interlink %0d times, %0d expected",
         id,
         good_count(
             PORT_INTER, id
         ),
         inter
         ));
  if (good_count(PORT_HOST, id) != host)
    fail($sformatf(
         "frame %0d reached the host %0d times, %0d expected", id, good_count(PORT_HOST, id), host
         ));
  if (good_count(PORT_A, id) + good_count(PORT_B, id) != forward)
    fail($sformatf(
         "frame %0d forwarded %0d times, %0d expected",
         id,
         good_count(
             PORT_A, id
         ) + good_count(
             PORT_B, id
         ),
         forward
         ));
endfunction

// Sends a ring frame and waits until it has ended and left
task automatic send_alone(int port, bytes_t data, bit bad = 0);
  send(port, data, bad, cycle + 4);
  do @(posedge clk); while (!sources_idle());
  wait_cycles(400);
endtask

// RING OF 64 NODES WITH 768 SOURCES
function automatic bit [47:0] pick_ring_da();
  int pick;
  int node;
  pick = $urandom_range(99);
  node = $urandom_range(NODES - 1);
  if (pick < 40) return MCAST;
  if (pick < 50) return BCAST;
  if (pick < 75) return UNKNOWN;
  if (pick < 88)
    return $urandom_range(
        1
    ) ? u_ring.node_mac[node] : ring_proxy_mac(
        node, $urandom_range(PROXIES_PER_NODE - 1)
    );
  return OWN_MAC;
endfunction

function automatic int pick_length();
  int pick;
  pick = $urandom_range(99);
  if (pick < 50) return 60;
  if (pick < 85) return 61 + $urandom_range(239);
  return 301 + $urandom_range(1199);
endfunction

task automatic test_ring_768();
  int frames;
  int length;
  int node;
  if (!$value$plusargs("frames=%d", frames)) frames = 400;
  bring_up(1);
  for (int n = 0; n < NODES; n++)
    for (int i = 0; i < PROXIES_PER_NODE; i++) u_ring.add_proxy(n, ring_proxy_mac(n, i));

  // The two links into the block lose and corrupt 1% each, every other link 0.02%
  u_ring.set_all_links(20, 200, 200);
  for (int d = 0; d < 2; d++) begin
    u_ring.set_link(0, d, 20, 10000, 10000);
    u_ring.set_link(NODES, d, 20, 10000, 10000);
  end

  // Every source once at minimum size, near line rate
  phase = "one minimum frame from every source";
  for (int s = 0; s < NODES * (PROXIES_PER_NODE + 1); s++) begin
    u_ring.send_frame(s % NODES, s / NODES - 1, pick_ring_da(), 60, $urandom_range(3
                      ) == 0 ? 16'hA064 : 16'h0000);
    wait_cycles(250);
  end

  // Mixed sizes from random sources at about 60% of line rate
  phase = "mixed frames";
  for (int k = 0; k < frames; k++) begin
    node   = $urandom_range(NODES - 1);
    length = pick_length();
    u_ring.send_frame(node, int'($urandom_range(PROXIES_PER_NODE)) - 1, pick_ring_da(), length,
                      $urandom_range(3) == 0 ? 16'hA064 : 16'h0000);
    wait_cycles(wire_cycles(length) * 5 / 3);
  end
  drain();
  read_counters();
  report_counters();
  check_ring_delivery();
endtask

// At most once everywhere, at least once where an intact copy arrived,
// and every loss a pending-twin case that TWIN_LOSS counted
function automatic void check_ring_delivery(int sources = NODES * (PROXIES_PER_NODE + 1));
  int intact_port[bit [63:0]];
  int intact_index[bit [63:0]];
  int intact_copies[bit [63:0]];
  int bad_port[bit [63:0]][$];
  int bad_index[bit [63:0]][$];
  int inter_good[longint unsigned];
  int host_good[longint unsigned];
  int forward_good[longint unsigned];
  bit known_form[longint unsigned];
  bit [63:0] key;
  bit [47:0] da;
  bytes_t data;
  longint unsigned form;
  longint unsigned content;
  longint header;
  bit lost;
  bit explained;
  int losses;
  int unexplained;
  int queue_drops;
  int ring_errors;
  int intact_frames;

  // Copies as they reached the block
  for (int p = 0; p < 2; p++) begin
    foreach (in_log[p][f]) begin
      if (tag_at(in_log[p][f].data) < 0) continue;
      key = source_key(in_log[p][f].data);
      if (in_log[p][f].bad) begin
        bad_port[key].push_back(p);
        bad_index[key].push_back(f);
      end else begin
        if (!intact_copies.exists(key)) begin
          intact_copies[key] = 0;
          intact_port[key]   = p;
          intact_index[key]  = f;
        end
        intact_copies[key]++;
        known_form[hash_of(delivered_form(in_log[p][f].data))] = 1;
      end
    end
  end

  // What the block sent
  foreach (out_log[PORT_INTER][f]) begin
    if (out_log[PORT_INTER][f].bad) continue;
    form = hash_of(out_log[PORT_INTER][f].data);
    inter_good[form] = inter_good.exists(form) ? inter_good[form] + 1 : 1;
    if (inter_good[form] == 2)
      fail($sformatf(
           "interlink got frame %012h seq %0d twice",
           mac_at(
               out_log[PORT_INTER][f].data, 6
           ),
           source_key(
               out_log[PORT_INTER][f].data
           ) & 64'hFFFF
           ));
    if (!known_form.exists(form)) fail("interlink got a frame that never reached the block intact");
  end
  foreach (out_log[PORT_HOST][f]) begin
    if (out_log[PORT_HOST][f].bad) continue;
    form = hash_of(out_log[PORT_HOST][f].data);
    host_good[form] = host_good.exists(form) ? host_good[form] + 1 : 1;
    if (host_good[form] == 2) fail("host got a frame twice");
    if (!known_form.exists(form)) fail("host got a frame that never reached the block intact");
  end
  for (int p = 0; p < 2; p++) begin
    foreach (out_log[p][f]) begin
      if (out_log[p][f].bad) continue;
      content = u_ring.content_of(out_log[p][f].data);
      forward_good[content] = forward_good.exists(content) ? forward_good[content] + 1 : 1;
      if (forward_good[content] == 2) fail("block forwarded a frame twice");
    end
  end

  // Directions the DA never asks for
  foreach (out_log[PORT_INTER][f])
  if (mac_at(out_log[PORT_INTER][f].data, 0) == OWN_MAC) fail("interlink got a frame to our MAC");
  foreach (out_log[PORT_HOST][f]) begin
    da = mac_at(out_log[PORT_HOST][f].data, 0);
    if (!da[40] && da != OWN_MAC) fail($sformatf("host got a frame to %012h", da));
  end
  for (int p = 0; p < 2; p++)
  foreach (out_log[p][f])
  if (mac_at(out_log[p][f].data, 0) == OWN_MAC) fail("block forwarded a frame to our MAC");

  // Each frame with an intact copy against the directions its DA asks for
  losses = 0;
  unexplained = 0;
  intact_frames = 0;
  foreach (intact_copies[k]) begin
    intact_frames++;
    data = in_log[intact_port[k]][intact_index[k]].data;
    header = in_log[intact_port[k]][intact_index[k]].header_cycle;
    da = mac_at(data, 0);
    form = hash_of(delivered_form(data));
    content = u_ring.content_of(data);
    lost = 0;
    if ((da[40] || da == UNKNOWN) && !inter_good.exists(form)) lost = 1;
    if ((da[40] || da == OWN_MAC) && !host_good.exists(form)) lost = 1;
    if (da != OWN_MAC && !forward_good.exists(content)) lost = 1;
    if (!lost) continue;
    losses++;
    explained = 0;
    if (intact_copies[k] == 1 && bad_port.exists(k)) begin
      foreach (bad_port[k][b]) begin
        if (bad_port[k][b] == intact_port[k]) continue;
        if (in_log[bad_port[k][b]][bad_index[k][b]].header_cycle <= header + RACE_CYCLES &&
            in_log[bad_port[k][b]][bad_index[k][b]].end_cycle + CLEAR_SLACK >= header)
          explained = 1;
      end
    end
    if (!explained) begin
      unexplained++;
      if (unexplained <= 5)
        fail($sformatf(
             "frame %012h seq %0d DA %012h reached %s intact at cycle %0d and was lost without a pending twin",
             k[63:16],
             k[15:0],
             da,
             intact_port[k] == PORT_A ? "A" : "B",
             header
             ));
    end
  end

  queue_drops = 0;
  for (int e = 0; e < 4; e++)
  queue_drops += out_counter(e, `CRS_EV_DROP_NORMAL) + out_counter(e, `CRS_EV_DROP_EXPRESS);
  $display("RING frames with an intact copy %0d, lost %0d, lost without a pending twin %0d",
           intact_frames, losses, unexplained);
  $display("RING queue drops %0d, TWIN_LOSS %0d, STASH_OVF %0d (stash pressure)", queue_drops,
           global_counter(`CRS_EV_TWIN_LOSS), global_counter(`CRS_EV_STASH_OVF));
  $display("RING history stash now %0d, high-water %0d of %0d", hist_stash[3:0], hist_stash[11:8],
           `CRS_STASH);
  if (hist_stash[11:8] > `CRS_STASH || hist_stash[3:0] > hist_stash[11:8] || hist_stash[31:12] != 0
      || hist_stash[7:4] != 0)
    fail($sformatf("HIST_STASH reads 0x%08h", hist_stash));
  if (global_counter(`CRS_EV_STASH_OVF) != 0 && hist_stash[11:8] != `CRS_STASH)
    fail("stash overwrites counted without a full stash");
  if (queue_drops != 0) fail($sformatf("%0d frames dropped in the egress queues", queue_drops));
  expect_counter("TWIN_LOSS", global_counter(`CRS_EV_TWIN_LOSS), losses - unexplained);
  if (intact_frames < sources) fail("fewer frames than sources arrived");

  ring_errors = u_ring.errors;
  u_ring.check_final();
  if (u_ring.errors != ring_errors || ring_errors != 0) fail({"ring: ", u_ring.first_error});
endfunction

// 512 PROXIES BEHIND THE INTERLINK
task automatic test_proxies_512();
  bytes_t frame;
  bytes_t sent[int];
  bit [15:0] expected_seq[int];
  bit [47:0] sa;
  longint start;
  int id;
  int offset;
  int out_frames[2];
  bit [31:0] status;

  bring_up(1);
  u_ring.set_all_links(20, 0, 0);
  start = cycle + 10;

  // Two rounds from every proxy, a quarter of them multicast
  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < `CRS_PROXY_ENTRIES; k++) begin
      id = 1 + round * 1000 + k;
      frame = build_frame(
          k % 4 == 0 ? MCAST : UNKNOWN,
          local_proxy_mac(
              k
          ),
          60 + (k % 3) * 20,
          id,
          0,
          0,
          0,
          k % 2 == 0 ? ETYPE_IPV4 : ETYPE_TEST
      );
      sent[id] = frame;
      expected_seq[id] = 16'(round);
      send(PORT_INTER, frame, 0, start + 400 * (round * `CRS_PROXY_ENTRIES + k));
    end
  end
  drain();
  read_counters();
  expect_counter("PROXY_REFUSED with 512 proxies", global_counter(`CRS_EV_PROXY_REFUSED), 0);

  // One more SA is refused, a known proxy still sends
  phase = "proxy past capacity";
  send(PORT_INTER, build_frame(MCAST, local_proxy_mac(`CRS_PROXY_ENTRIES), 70, 5000));
  frame = build_frame(MCAST, local_proxy_mac(7), 70, 5001);
  sent[5001] = frame;
  expected_seq[5001] = 16'd2;
  send(PORT_INTER, frame);
  drain();
  read_counters();
  report_counters();
  reg_read(`CRS_REG_IRQ_STATUS, status);

  // Each frame once on A and once on B with its proxy's own sequence
  tally_outputs();
  for (int p = 0; p < 2; p++) begin
    out_frames[p] = 0;
    foreach (out_log[p][f]) begin
      if (out_log[p][f].bad) begin
        fail($sformatf("ring %0d sent a frame marked bad", p));
        continue;
      end
      out_frames[p]++;
      id = frame_id(out_log[p][f].data);
      sa = mac_at(out_log[p][f].data, 6);
      offset = tag_at(out_log[p][f].data);
      if (!sent.exists(id) || offset < 0) begin
        fail($sformatf("ring %0d sent an unexpected frame from %012h", p, sa));
        continue;
      end
      if (word_at(out_log[p][f].data, offset + 4) != expected_seq[id])
        fail($sformatf(
             "frame %0d from %012h left with sequence %0d, %0d expected",
             id,
             sa,
             word_at(
                 out_log[p][f].data, offset + 4
             ),
             expected_seq[id]
             ));
    end
  end
  foreach (sent[i]) begin
    if (good_count(PORT_A, i) != 1 || good_count(PORT_B, i) != 1)
      fail($sformatf(
           "frame %0d left %0d times on A and %0d on B",
           i,
           good_count(
               PORT_A, i
           ),
           good_count(
               PORT_B, i
           )
           ));
    if (good_count(PORT_HOST, i) != (mac_at(sent[i], 0) == MCAST ? 1 : 0))
      fail($sformatf("frame %0d reached the host %0d times", i, good_count(PORT_HOST, i)));
  end
  if (good_count(PORT_HOST, 5000) + good_count(PORT_A, 5000) + good_count(PORT_B, 5000) != 0)
    fail("frame of the refused SA was not dropped");
  if (out_log[PORT_INTER].size() != 0)
    fail($sformatf("interlink got %0d frames back from the ring", out_log[PORT_INTER].size()));

  // Every copy that came back round the ring was removed
  expect_counter("RX_OWN on A", port_counter(PORT_A, `CRS_EV_RX_OWN), out_frames[PORT_B]);
  expect_counter("RX_OWN on B", port_counter(PORT_B, `CRS_EV_RX_OWN), out_frames[PORT_A]);
  expect_counter("SA_DROP on the interlink", port_counter(PORT_INTER, `CRS_EV_SA_DROP), 1);
  expect_counter("PROXY_REFUSED", global_counter(`CRS_EV_PROXY_REFUSED), 1);
  if (!status[`CRS_IRQ_PROXY_REFUSED]) fail("IRQ_STATUS.PROXY_REFUSED not set");
  if (u_ring.errors != 0) fail({"ring: ", u_ring.first_error});
  u_ring.check_final();
  if (u_ring.errors != 0) fail({"ring: ", u_ring.first_error});
endtask

// PROXY AGES OUT AND RETURNS
localparam int RETURN_TICK = 1000;
localparam int RETURN_FORGET = 40;  // ticks, above the ring round trip of about 17,000 cycles

task automatic send_spaced(int port, bit [47:0] da, bit [47:0] sa, int count, int first_id);
  longint start;
  start = cycle + 10;
  for (int k = 0; k < count; k++)
    send(port, build_frame(da, sa, 64 + k, first_id + k, 0, 0, 0, ETYPE_IPV4), 0, start + 500 * k);
  drain();
endtask

task automatic test_proxy_return();
  bit [47:0] proxy;
  bit [15:0] seen_seq[$];
  bit [15:0] expected[$];
  int host_frames;
  int sup_frames;
  int offset;
  int id;
  longint proxy_last;

  proxy = local_proxy_mac(16'hAA01);
  bring_up(1);
  u_ring.set_all_links(20, 0, 0);
  reg_write(`CRS_REG_TICK, RETURN_TICK);
  reg_write(`CRS_REG_PROXY_FORGET, RETURN_FORGET);

  // The first tick starts a supervision round, which takes this node's sequence number 0. It is
  // let through before any traffic. The next round is SUP_INTERVAL ticks away, past the end.
  phase = "first supervision round";
  wait_cycles(3 * RETURN_TICK);
  drain();

  // This node's counter runs ahead of the proxy's between its two visits
  phase = "first visit";
  send_spaced(PORT_HOST, MCAST, OWN_MAC, 3, 100);
  send_spaced(PORT_INTER, MCAST, proxy, 5, 200);
  proxy_last = in_log[PORT_INTER][$].end_cycle;
  send_spaced(PORT_HOST, MCAST, OWN_MAC, 50, 300);
  host_frames = 53;
  phase = "proxy aging";
  while (cycle < proxy_last + longint'((RETURN_FORGET + 8) * RETURN_TICK)) @(posedge clk);
  phase = "second visit";
  send_spaced(PORT_INTER, MCAST, proxy, 5, 400);
  read_counters();
  report_counters();

  // One supervision frame of this node on each ring port, with sequence 0
  for (int p = 0; p < 2; p++) begin
    sup_frames = 0;
    foreach (out_log[p][f]) begin
      offset = tag_at(out_log[p][f].data);
      if (mac_at(out_log[p][f].data, 6) != OWN_MAC || offset < 0) continue;
      if (word_at(out_log[p][f].data, offset + 6) != `CRS_ETYPE_SUP) continue;
      sup_frames++;
      if (word_at(out_log[p][f].data, offset + 4) != 16'd0)
        fail($sformatf("ring %0d supervision frame with sequence %0d", p,
                       word_at(out_log[p][f].data, offset + 4)));
    end
    expect_counter($sformatf("supervision frames on ring %0d", p), sup_frames, 1);
  end

  // The proxy starts from this node's counter at each learning
  for (int k = 0; k < 5; k++) expected.push_back(16'(1 + 3 + k));
  for (int k = 0; k < 5; k++) expected.push_back(16'(1 + host_frames + k));
  for (int p = 0; p < 2; p++) begin
    seen_seq.delete();
    foreach (out_log[p][f]) begin
      if (mac_at(out_log[p][f].data, 6) != proxy) continue;
      offset = tag_at(out_log[p][f].data);
      if (offset < 0 || out_log[p][f].bad) fail($sformatf("ring %0d sent a bad proxy frame", p));
      else seen_seq.push_back(word_at(out_log[p][f].data, offset + 4));
    end
    if (seen_seq != expected)
      fail($sformatf("ring %0d proxy sequences %p, %p expected", p, seen_seq, expected));
  end

  // Nothing returns to the interlink or the host, and every node delivers every frame
  tally_outputs();
  for (int k = 0; k < host_frames; k++) begin
    id = k < 3 ? 100 + k : 300 + k - 3;
    if (good_count(PORT_INTER, id) != 1)
      fail($sformatf(
           "host frame %0d reached the interlink %0d times", id, good_count(PORT_INTER, id)));
  end
  for (int k = 0; k < 10; k++) begin
    id = k < 5 ? 200 + k : 400 + k - 5;
    if (good_count(PORT_HOST, id) != 1)
      fail($sformatf("proxy frame %0d reached the host %0d times", id, good_count(PORT_HOST, id)));
  end
  expect_counter("interlink frames", out_log[PORT_INTER].size(), host_frames);
  expect_counter("host frames", out_log[PORT_HOST].size(), 10);
  expect_counter("RX_OWN on A and B", port_counter(PORT_A, `CRS_EV_RX_OWN) + port_counter(
                 PORT_B, `CRS_EV_RX_OWN), 2 * (1 + host_frames + 10));
  u_ring.check_final();
  expect_counter("ring node deliveries", u_ring.deliveries, NODES * (1 + host_frames + 10));
  if (u_ring.errors != 0) fail({"ring: ", u_ring.first_error});
endtask

// TWINS ON THE SAME AND ADJACENT CYCLES
task automatic test_twins_offset();
  bytes_t frame;
  bit [47:0] source;
  bit [47:0] da;
  longint start;
  int first;
  int id;
  int seen_offset;
  int host_dups;
  source = 48'h0A_00_00_00_00_C1;
  bring_up(0);
  id = 1;
  host_dups = 0;
  for (int offset = 0; offset < 4; offset++) begin
    for (int order = 0; order < 2; order++) begin
      for (int kind = 0; kind < 2; kind++) begin
        first = order;
        da = kind == 0 ? MCAST : UNKNOWN;
        frame = build_frame(da, source, 60 + 4 * id, id, 1, first == PORT_B, 16'(100 + id));
        start = cycle + 20;
        send(first, frame, 0, start);
        send(1 - first, twin_of(frame), 0, start + offset);
        do @(posedge clk); while (!sources_idle());
        wait_cycles(600);
        seen_offset = int'(in_log[1-first][$].first_cycle - in_log[first][$].first_cycle);
        if (seen_offset != offset)
          fail($sformatf("twin %0d started %0d cycles apart, %0d intended", id, seen_offset, offset
               ));
        if (kind == 0) host_dups++;
        id++;
      end
    end
  end
  drain();
  read_counters();
  report_counters();
  tally_outputs();
  for (int i = 1; i < id; i++) expect_delivery(i, 1, (i - 1) % 2 == 0 ? 1 : 0, 1);
  expect_counter("DUP_FWD on A and B", port_counter(PORT_A, `CRS_EV_DUP_FWD) + port_counter(
                 PORT_B, `CRS_EV_DUP_FWD), id - 1);
  expect_counter("DUP_INTER on A and B", port_counter(PORT_A, `CRS_EV_DUP_INTER) + port_counter(
                 PORT_B, `CRS_EV_DUP_INTER), id - 1);
  expect_counter("DUP_HOST on A and B", port_counter(PORT_A, `CRS_EV_DUP_HOST) + port_counter(
                 PORT_B, `CRS_EV_DUP_HOST), host_dups);
  expect_counter("TWIN_LOSS", global_counter(`CRS_EV_TWIN_LOSS), 0);
  expect_counter("BEHIND", global_counter(`CRS_EV_BEHIND), 0);
endtask

// SEQUENCE WRAP DURING A WINDOW SLIDE
task automatic wrap_frame(int port, bit [15:0] seq, bit twin = 0);
  bytes_t frame;
  frame = build_frame(MCAST, 48'h0A_00_00_00_00_C2, 60, 70000 + seq, 1, 0, seq);
  send_alone(port, twin ? twin_of(frame) : frame);
endtask

task automatic test_seq_wrap_slide();
  int delivered[$];
  int inside_window[4];
  bring_up(0);

  // Window up to 65479, then a slide over the wrap that keeps 65475 to 65479
  for (int q = 65470; q <= 65479; q++) begin
    wrap_frame(PORT_A, 16'(q));
    delivered.push_back(q);
  end
  wrap_frame(PORT_A, 16'd2);
  delivered.push_back(2);
  for (int q = 65470; q <= 65479; q++) wrap_frame(PORT_B, 16'(q), 1);
  wrap_frame(PORT_B, 16'd2, 1);

  // New sequences on both sides of the wrap inside the window
  inside_window = '{65500, 65535, 0, 1};
  foreach (inside_window[i]) begin
    wrap_frame(PORT_A, 16'(inside_window[i]));
    wrap_frame(PORT_B, 16'(inside_window[i]), 1);
    delivered.push_back(inside_window[i]);
  end

  // Slides by one and by 37, then late copies behind and inside the window
  wrap_frame(PORT_A, 16'd3);
  wrap_frame(PORT_B, 16'd3, 1);
  delivered.push_back(3);
  wrap_frame(PORT_B, 16'd40, 1);
  wrap_frame(PORT_A, 16'd40);
  delivered.push_back(40);
  wrap_frame(PORT_A, 16'd65500);
  wrap_frame(PORT_B, 16'd65535, 1);
  drain();
  read_counters();
  report_counters();
  tally_outputs();
  foreach (delivered[i]) expect_delivery(70000 + delivered[i], 1, 1, 1);
  expect_counter("BEHIND", global_counter(`CRS_EV_BEHIND), 6);
  for (int k = `CRS_EV_DUP_FWD; k <= `CRS_EV_DUP_HOST; k++) begin
    expect_counter($sformatf("DUP %0d on B", k), port_counter(PORT_B, k), 12);
    expect_counter($sformatf("DUP %0d on A", k), port_counter(PORT_A, k), 1);
  end
  expect_counter("TWIN_LOSS", global_counter(`CRS_EV_TWIN_LOSS), 0);
endtask

// BAD FCS AFTER CUT-THROUGH WITH ITS BIT PENDING
task automatic test_twin_pending_fcs();
  bytes_t frame;
  bit [47:0] source;
  bit [15:0] seqs[4];
  longint start;
  bit [31:0] status;
  source = 48'h0A_00_00_00_00_C3;
  seqs = '{16'd15, 16'd21, 16'd16, 16'd22};  // in window and ahead, twin before and after the clear
  bring_up(0);
  send_alone(PORT_A, build_frame(MCAST, source, 60, 900, 1, 0, 16'd20));
  for (int c = 0; c < 4; c++) begin
    frame = build_frame(MCAST, source, 800, 901 + c, 1, 0, seqs[c]);
    start = cycle + 10;
    send(PORT_A, frame, 1, start);
    if (c < 2) send(PORT_B, twin_of(frame), 0, start + 300);
    else send(PORT_B, twin_of(frame), 0, start + wire_cycles(800) + 100);
    do @(posedge clk); while (!sources_idle());
    wait_cycles(600);
    if (c < 2 && in_log[PORT_B][$].header_cycle >= in_log[PORT_A][$].end_cycle)
      fail("twin did not arrive while the first copy was pending");
    if (c >= 2 && in_log[PORT_B][$].header_cycle <= in_log[PORT_A][$].end_cycle + CLEAR_SLACK)
      fail("twin did not arrive after the clear");
  end
  drain();
  read_counters();
  report_counters();
  reg_read(`CRS_REG_IRQ_STATUS, status);
  tally_outputs();
  expect_delivery(900, 1, 1, 1);
  expect_delivery(901, 0, 0, 0);
  expect_delivery(902, 0, 0, 0);
  expect_delivery(903, 1, 1, 1);
  expect_delivery(904, 1, 1, 1);
  expect_counter("TWIN_LOSS", global_counter(`CRS_EV_TWIN_LOSS), 2);
  expect_counter("RX_BAD_FCS on A", port_counter(PORT_A, `CRS_EV_RX_BAD_FCS), 4);
  expect_counter("DUP_INTER on B", port_counter(PORT_B, `CRS_EV_DUP_INTER), 2);
  expect_counter("BEHIND", global_counter(`CRS_EV_BEHIND), 0);
  if (!status[`CRS_IRQ_TWIN_LOSS]) fail("IRQ_STATUS.TWIN_LOSS not set");
endtask

// CORRUPTED SEQUENCE FAR AHEAD OF THE WINDOW
task automatic test_seq_corrupt_ahead();
  bytes_t frame;
  bit [47:0] source;
  longint start;
  int offset;
  source = 48'h0A_00_00_00_00_C4;
  bring_up(0);
  for (int q = 100; q <= 113; q++) begin
    frame = build_frame(MCAST, source, q == 113 ? 600 : 60 + q % 7, 800 + q, 1, 0, 16'(q));
    if (q == 105 || q == 113) begin
      // The A copy arrives with its sequence bit 13 flipped and a bad FCS
      offset = tag_at(frame);
      start  = cycle + 10;
      send(PORT_B, twin_of(frame), 0, q == 105 ? start + 700 : start + 200);
      frame[offset+4] = frame[offset+4] ^ 8'h20;
      send(PORT_A, frame, 1, start);
      do @(posedge clk); while (!sources_idle());
      wait_cycles(600);
    end else begin
      send_alone(PORT_A, frame);
      send_alone(PORT_B, twin_of(frame));
    end
  end
  drain();
  read_counters();
  report_counters();
  tally_outputs();
  for (int q = 100; q <= 113; q++) expect_delivery(800 + q, 1, 1, 1);
  expect_counter("BEHIND", global_counter(`CRS_EV_BEHIND), 0);
  expect_counter("TWIN_LOSS", global_counter(`CRS_EV_TWIN_LOSS), 0);
  expect_counter("RX_BAD_FCS on A", port_counter(PORT_A, `CRS_EV_RX_BAD_FCS), 2);
endtask

// INTERLINK FRAME WITH A BAD FCS LEAVES NO PROXY
task automatic test_proxy_fcs_leaves_none();
  bit [47:0] proxy[2];
  bit [15:0] etype[2];
  proxy = '{local_proxy_mac(16'hBB01), local_proxy_mac(16'hBB02)};
  etype = '{ETYPE_IPV4, ETYPE_TEST};  // cut through and held
  bring_up(0);
  for (int x = 0; x < 2; x++) begin
    send_alone(PORT_INTER, build_frame(UNKNOWN, proxy[x], 300, 600 + x, 0, 0, 0, etype[x]), 1);
    wait_cycles(300);
    send_alone(PORT_A, build_frame(MCAST, proxy[x], 80, 610 + x, 1, 0, 16'd1));
    send_alone(PORT_INTER, build_frame(UNKNOWN, proxy[x], 200, 620 + x, 0, 0, 0, etype[x]));
    wait_cycles(300);
    send_alone(PORT_A, build_frame(MCAST, proxy[x], 80, 630 + x, 1, 0, 16'd2));
  end
  drain();
  read_counters();
  report_counters();
  tally_outputs();
  for (int x = 0; x < 2; x++) begin
    expect_delivery(610 + x, 1, 1, 1);
    expect_delivery(630 + x, 0, 0, 0);
    if (good_count(PORT_A, 600 + x) + good_count(PORT_B, 600 + x) != 0)
      fail($sformatf("interlink frame %0d with a bad FCS left good", 600 + x));
    if (good_count(PORT_A, 620 + x) != 1 || good_count(PORT_B, 620 + x) != 1)
      fail($sformatf("interlink frame %0d did not reach A and B once each", 620 + x));
  end
  expect_counter("RX_OWN on A", port_counter(PORT_A, `CRS_EV_RX_OWN), 2);
  expect_counter("RX_BAD_FCS on the interlink", port_counter(PORT_INTER, `CRS_EV_RX_BAD_FCS), 2);
  expect_counter("PROXY_REFUSED", global_counter(`CRS_EV_PROXY_REFUSED), 0);
endtask

task automatic run_scale_test(string name);
  case (name)
    "ring_768": test_ring_768();
    "proxies_512": test_proxies_512();
    "proxy_return": test_proxy_return();
    "twins_offset": test_twins_offset();
    "seq_wrap_slide": test_seq_wrap_slide();
    "twin_pending_fcs": test_twin_pending_fcs();
    "seq_corrupt_ahead": test_seq_corrupt_ahead();
    "proxy_fcs_leaves_none": test_proxy_fcs_leaves_none();
    default: fail("no such test");
  endcase
endtask
