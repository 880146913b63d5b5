// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// COMMON ADDRESSES
localparam bit [47:0] UNKNOWN_1 = 48'h0E_00_00_00_00_01;
localparam bit [47:0] UNKNOWN_2 = 48'h0E_00_00_00_00_02;
localparam bit [47:0] FOREIGN = 48'h02_99_99_99_99_99;

bit [15:0] node_seq[bit [47:0]];

function automatic bit [15:0] take_seq(bit [47:0] node);
  if (!node_seq.exists(node)) node_seq[node] = 16'd1;
  node_seq[node] = node_seq[node] + 16'd1;
  return node_seq[node] - 16'd1;
endfunction

// Learns a ring node and a proxy, then waits for the outputs to settle
task automatic learn_tables(int nodes = 2, int proxies = 1);
  for (int n = 1; n <= nodes; n++)
    send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, node_mac(n), take_seq(node_mac(n))));
  for (int x = 1; x <= proxies; x++) send(PORT_INTER, make_frame(MCAST, proxy_mac(x), 80));
  drain();
endtask

// Sends a frame on one ring port and its twin on the other after a delay
task automatic send_pair(int first, bytes_t data, longint delay, bit bad_first = 0);
  longint start;
  start = cycle + 4;
  send(first, data, bad_first, start);
  send(1 - first, twin_of(data), 0, start + delay);
endtask

// RING RULES
task automatic test_rules_ring();
  bit [47:0] n2;
  bit [47:0] n3;
  n2 = node_mac(2);
  n3 = node_mac(3);
  learn_tables(1, 1);

  send(PORT_A, ring_frame(PORT_A, OWN_MAC, n2, take_seq(n2)));
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), n2, take_seq(n2), 90));
  send(PORT_A, ring_frame(PORT_A, MCAST, n2, take_seq(n2), 80));
  send(PORT_A, ring_frame(PORT_A, BCAST, n2, take_seq(n2), 120, 16'h86DD));
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, n2, take_seq(n2), 64));
  send(PORT_A, ring_frame(PORT_A, node_mac(1), n2, take_seq(n2), 70));
  send(PORT_A, ring_frame(PORT_A, MCAST, OWN_MAC, 16'd5));
  send(PORT_A, ring_frame(PORT_A, MCAST, proxy_mac(1), 16'd5));
  send(PORT_A, make_frame(SUP_DA, n2, 66, 16'h88FB, 1, take_seq(n2), 0));
  send(PORT_A, make_frame(MCAST, n2, 60, 16'h0800, 1, take_seq(n2), 0, NET_ID ^ 3'd1));
  send(PORT_A, make_frame(MCAST, n3, 60, 16'h0800));
  send(PORT_A, make_frame(node_mac(1), n3, 60, 16'h0800));
  send(PORT_A, make_frame(OWN_MAC, n3, 70, 16'h0806));
  send(PORT_B, ring_frame(PORT_B, MCAST, node_mac(4), take_seq(node_mac(4)), 100, 16'h0800, 1));
  send(PORT_B, make_frame(OWN_MAC, n3, 80, 16'h0800, 0, 0, 0, NET_ID, 1));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, 16'd40, 200, 16'h88CC));
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_2, node_mac(5), take_seq(node_mac(5)), 60));
endtask

// INTERLINK RULES
task automatic test_rules_inter();
  bit [47:0] p1;
  bit [47:0] p2;
  p1 = proxy_mac(1);
  p2 = proxy_mac(2);
  learn_tables(1, 0);

  send(PORT_INTER, make_frame(UNKNOWN_1, p1, 60));
  send(PORT_INTER, make_frame(MCAST, p1, 90, 16'h86DD));
  send(PORT_INTER, make_frame(OWN_MAC, p1, 60, 16'h0806));
  send(PORT_INTER, make_frame(p1, p2, 64));
  send(PORT_INTER, make_frame(UNKNOWN_1, p2, 120, 16'h88B8, 0, 0, 0, NET_ID, 1));
  send(PORT_INTER, make_frame(node_mac(1), p2, 100, 16'h88BA));
  send(PORT_INTER, make_frame(UNKNOWN_2, p2, 90, 16'h88F7));
  send(PORT_INTER, make_frame(UNKNOWN_2, p2, 110, 16'h0050));
  send(PORT_INTER, make_frame(UNKNOWN_2, p1, 200, 16'h88CC));
  send(PORT_INTER, make_frame(UNKNOWN_2, p1, 100, 16'h892F));
  send(PORT_INTER, make_frame(UNKNOWN_2, p1, 40));
  send(PORT_INTER, make_frame(UNKNOWN_2, p1, 300, 16'h0800, 0, 0, 0, NET_ID, 1));
endtask

// HOST RULES
task automatic test_rules_host();
  learn_tables(1, 1);

  send(PORT_HOST, make_frame(MCAST, FOREIGN, 60));
  send(PORT_HOST, make_frame(proxy_mac(1), OWN_MAC, 80));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 100));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60, 16'h86DD));
  send(PORT_HOST, make_frame(UNKNOWN_2, OWN_MAC, 300, 16'h88CC));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 44, 16'h0806, 0, 0, 0, NET_ID, 1));
endtask

// MODES
task automatic send_mode_set(int round);
  bit [47:0] n5;
  n5 = node_mac(5);
  send(PORT_A, ring_frame(PORT_A, MCAST, n5, take_seq(n5), 70 + round));
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, node_mac(6), take_seq(node_mac(6)), 80));
  send(PORT_B, make_frame(MCAST, node_mac(7), 64));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 80 + round));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 66));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(10 + round), 68));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 72 + round));
  send(PORT_HOST, make_frame(proxy_mac(1), OWN_MAC, 76));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 78));
endtask

task automatic test_modes();
  bit [1:0] modes[5];
  modes = '{2'b11, 2'b01, 2'b10, 2'b00, 2'b11};
  learn_tables(1, 1);
  foreach (modes[m]) begin
    set_mode(modes[m][0], modes[m][1]);
    send_mode_set(m);
    drain();
  end
endtask

// DUPLICATE DISCARD
task automatic test_duplicates();
  bit [47:0] s;
  bit [15:0] q;
  bytes_t frame;
  s = node_mac(20);
  learn_tables(1, 1);

  // Twin after the first copy ended, each way round
  send_pair(PORT_A, ring_frame(PORT_A, MCAST, s, 16'd100), 600);
  drain();
  send_pair(PORT_B, ring_frame(PORT_B, MCAST, s, 16'd101), 600);
  drain();

  // Twin while the first copy is still pending
  send_pair(PORT_A, ring_frame(PORT_A, UNKNOWN_1, s, 16'd102, 400), 100);
  drain();
  send_pair(PORT_B, ring_frame(PORT_B, OWN_MAC, s, 16'd103, 300), 200);
  drain();

  // Same sequence, different directions
  send(PORT_A, ring_frame(PORT_A, OWN_MAC, s, 16'd104));
  drain();
  send(PORT_B, ring_frame(PORT_B, MCAST, s, 16'd104));
  drain();

  // Behind, far ahead, and back inside the new window
  send(PORT_A, ring_frame(PORT_A, MCAST, s, 16'd100 - 16'd200));
  send(PORT_A, ring_frame(PORT_A, MCAST, s, 16'd5104));
  send(PORT_A, ring_frame(PORT_A, MCAST, s, 16'd5060));
  send(PORT_A, ring_frame(PORT_A, MCAST, s, 16'd5000));
  drain();
  send(PORT_B, ring_frame(PORT_B, MCAST, s, 16'd5060));
  drain();

  // Wrap of the sequence number
  q = 16'd65530;
  for (int k = 0; k < 12; k++) begin
    frame = ring_frame(PORT_A, UNKNOWN_1, node_mac(21), q);
    send(PORT_A, frame);
    send(PORT_B, twin_of(frame), 0, cycle + 300 + 300 * k);
    q = q + 16'd1;
  end
  drain();

  // A source seen on B first
  for (int k = 0; k < 4; k++) begin
    frame = ring_frame(PORT_B, MCAST, node_mac(22), 16'(7 + k), 90);
    send(PORT_B, frame);
    send(PORT_A, twin_of(frame), 0, cycle + 700 + 250 * k);
  end
endtask

// TWINS FAR APART
task automatic test_twins_far();
  bytes_t frames[$];
  longint start;
  learn_tables(1, 1);
  start = cycle + 10;
  for (int k = 0; k < 100; k++)
    frames.push_back(ring_frame(PORT_A, UNKNOWN_1, node_mac(30), 16'(k), 60 + (k % 7) * 10));
  foreach (frames[k]) send(PORT_A, frames[k], 0, start);

  // Copies on B trail by about forty frames
  for (int k = 40; k < 100; k++) send(PORT_B, twin_of(frames[k]), 0, start + 40 * 250);
  drain();
  for (int k = 0; k <= 39; k++) send(PORT_B, twin_of(frames[k]));
  for (int k = 100; k < 110; k++)
    send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, node_mac(30), 16'(k), 60));
endtask

// TWINS IN THE SAME OR ADJACENT CYCLES
task automatic test_twins_same_cycle();
  bytes_t frame;
  longint start;
  learn_tables(1, 1);
  start = cycle + 10;
  for (int k = 0; k < 24; k++) begin
    frame = ring_frame(PORT_A, k % 3 == 0 ? MCAST : UNKNOWN_1, node_mac(40 + k % 4), 16'(200 + k),
                       60 + 4 * k);
    send(PORT_A, frame, 0, start + 400 * k);
    send(PORT_B, twin_of(frame), 0, start + 400 * k + (k % 4));
  end
endtask

// ERRORS
task automatic test_errors();
  bytes_t frame;
  longint start;
  learn_tables(1, 1);

  // Runts
  send(PORT_A, make_frame(MCAST, node_mac(50), 20));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 23));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 12));
  drain();

  // Bad FCS and size error on the ring, then the good twin
  frame = ring_frame(PORT_A, MCAST, node_mac(51), 16'd1, 200);
  send(PORT_A, frame, 1);
  drain();
  send(PORT_B, twin_of(frame));
  drain();
  frame = make_frame(MCAST, node_mac(51), 150, 16'h0800, 1, 16'd2, 0, NET_ID, 0, 16'h6005, 2);
  send(PORT_A, frame);
  drain();
  frame = ring_frame(PORT_B, MCAST, node_mac(51), 16'd2, 150);
  send(PORT_B, frame);
  drain();

  // Oversize on the ring and the interlink
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(52), 16'd1, 1600));
  drain();
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 1580, 16'h88CC));
  drain();

  // Interlink: cut-through and held, bad FCS, new proxy removed at the bad end
  send(PORT_INTER, make_frame(MCAST, proxy_mac(5), 300), 1);
  drain();
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(5), 90));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 200, 16'h88CC), 1);
  drain();

  // Host frame with a bad FCS is held and dropped
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 200), 1);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 100));
  drain();

  // Twin that relied on a copy which then ended bad
  frame = ring_frame(PORT_A, MCAST, node_mac(53), 16'd9, 1000);
  send_pair(PORT_A, frame, 300, 1);
  drain();
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(53), 16'd10, 100));
endtask

// LATENCY, RING INPUTS
bit [15:0] latency_types[8] = '{
    16'h0800,
    16'h86DD,
    16'h0806,
    16'h88B8,
    16'h88BA,
    16'h88F7,
    16'h0040,
    16'h88CC
};

// Each frame kind is sent at every arrival phase: 8 start offsets within the crossbar calendar and
// the lookup slots, times 3 places of byte 0 in the line-rate pacing. Frame starts are whole rounds
// of 8 cycles apart before the offset, and far enough apart for the outputs to be idle again.
// Length does not move byte 0 of a cut-through frame, so no cut-through frame is longer than 300
// bytes, which keeps the sweep short. Held frames keep 1,000 bytes, because their figure grows
// with length.
localparam int ARRIVAL_OFFSETS = 8;
localparam int ARRIVAL_PLACES = 3;
localparam int LATENCY_MARGIN = 160;  // output tail and egress choice after the input ends

function automatic longint latency_spacing(int length, bit held);
  longint busy;
  busy = (longint'(length) * 8 + 2) / 3;
  if (held) busy = 2 * busy;
  return (busy + LATENCY_MARGIN + 7) / 8 * 8;
endfunction

function automatic void open_arrival_phase(int offset, int place, longint from);
  arrival_phase_from.push_back(from);
  arrival_phase_name.push_back($sformatf("offset %0d place %0d", offset, place));
endfunction

// A supervision round would share the ring outputs with the frames measured, so the next tick is
// pushed past the end of the test. The first frame keeps the calendar phase it had before the
// register write, which makes phase 0 the phase of earlier runs.
task automatic latency_start(output longint at);
  at = cycle + 10;
  set_tick(2_000_000_000);
  while (at < cycle + 10) at += 8;
  u_model.latency_marking = 1;
endtask

task automatic test_latency_ring();
  bit [47:0] node_a;
  bit [47:0] node_b;
  bytes_t frame;
  longint at;
  int length;
  node_a = node_mac(60);
  node_b = node_mac(61);
  learn_tables(1, 1);
  latency_start(at);
  for (int place = 0; place < ARRIVAL_PLACES; place++) begin
    for (int offset = 0; offset < ARRIVAL_OFFSETS; offset++) begin
      open_arrival_phase(offset, place, at);
      foreach (latency_types[t]) begin
        for (int size = 0; size < 3; size++) begin
          length = size == 0 ? 60 : 300;
          frame = ring_frame(PORT_A, MCAST, node_a, take_seq(node_a), length, latency_types[t],
                             size == 2);
          send_placed(PORT_A, frame, at + offset, place);
          at += latency_spacing(length, 0);

          length = 60 + 50 * size;
          frame  = ring_frame(PORT_B, MCAST, node_b, take_seq(node_b), length, latency_types[t]);
          send_placed(PORT_B, frame, at + offset, place);
          at += latency_spacing(length, 0);
        end
      end
    end
  end
endtask

// LATENCY, INTERLINK AND HOST INPUTS
// An interlink frame of a type without a length field (0x88CC here) and every host frame are held
// until their end, so they leave twice as late.
task automatic test_latency_inter_ring();
  bytes_t frame;
  longint at;
  int length;
  learn_tables(1, 1);
  latency_start(at);
  for (int place = 0; place < ARRIVAL_PLACES; place++) begin
    for (int offset = 0; offset < ARRIVAL_OFFSETS; offset++) begin
      open_arrival_phase(offset, place, at);
      foreach (latency_types[t]) begin
        for (int size = 0; size < 3; size++) begin
          if (size == 0 || latency_types[t] == 16'h0806) length = 60;
          else if (size == 2 && latency_types[t] == 16'h88CC) length = 1000;
          else length = 300;
          frame = make_frame(UNKNOWN_1, proxy_mac(1), length, latency_types[t], 0, 0, 0, NET_ID,
                             size == 2);
          send_placed(PORT_INTER, frame, at + offset, place);
          at += latency_spacing(length, latency_types[t] == 16'h88CC);
        end
      end
      for (int size = 0; size < 2; size++) begin
        length = size == 0 ? 60 : 500;
        send_placed(PORT_HOST, make_frame(MCAST, OWN_MAC, length), at + offset, place);
        at += latency_spacing(length, 1);
      end
    end
  end
endtask

// ALL PORTS AT LINE RATE
task automatic test_line_rate_all();
  longint start;
  learn_tables(1, 1);
  u_model.queue_drops_allowed = 1;
  set_ready(PORT_HOST, READY_RANDOM, 60);
  start = cycle + 10;
  require_queue_drops = 1;
  for (int k = 0; k < 300; k++) begin
    send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(70), 16'(k)), 0, start);
    send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, node_mac(71), 16'(k)), 0, start);
    send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 60), 0, start);
    send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60), 0, start);
  end
endtask

// RESET UNDER TRAFFIC
task automatic random_traffic(int frames, longint start, int spacing);
  for (int k = 0; k < frames; k++) begin
    send(PORT_A, ring_frame(
         PORT_A, MCAST, node_mac(80), take_seq(node_mac(80)), 60 + $urandom_range(300)), 0,
         start + spacing * k);
    send(PORT_B, ring_frame(
         PORT_B, UNKNOWN_1, node_mac(81), take_seq(node_mac(81)), 60 + $urandom_range(300)), 0,
         start + spacing * k);
    send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 60 + $urandom_range(300)), 0,
         start + spacing * k);
    send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60 + $urandom_range(300)), 0, start + spacing * k);
  end
endtask

task automatic test_reset_mid_traffic();
  bit [31:0] value;
  longint start;
  learn_tables(1, 1);
  random_traffic(4, cycle + 10, 1500);
  drain(200);

  // Long frames on every input, with the reset inside all of them
  start = cycle + 10;
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(80), take_seq(node_mac(80)), 1200), 0, start);
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, node_mac(81), take_seq(node_mac(81)), 1100), 0,
       start + 40);
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 1000), 0, start + 80);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 1300), 0, start + 120);
  random_traffic(3, start + 4000, 1500);
  wait_cycles(1200 + $urandom_range(800));
  if (!g_port[0].u_source.in_frame || !g_port[1].u_source.in_frame ||
      !g_port[2].u_source.in_frame || !g_port[3].u_source.in_frame)
    fail("an input was not inside a frame when reset came");

  // Reset, then a register write and the rest of each frame in the first cycle
  apply_reset(8);
  reg_write(`CRS_REG_MAC_LO, OWN_MAC[31:0]);
  reg_read(`CRS_REG_MAC_LO, value);
  if (value != OWN_MAC[31:0]) fail($sformatf("MAC_LO reads 0x%08h after reset", value));
  reg_read(`CRS_REG_STATUS, value);
  if (value[0]) fail("STATUS.init_done set during the init walk");
  configure();
  drain();
  learn_tables(1, 1);
  random_traffic(6, cycle + 10, 1500);
endtask

// RESET MARKER
task automatic test_reset_marker();
  learn_tables(1, 1);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(85), 16'd1, 1500));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 1400));
  wait_cycles(1200);
  apply_reset(4);
  configure();
  drain();
  learn_tables(1, 1);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(85), 16'd1, 200));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 150));
endtask

// HOST STALLED INSIDE A FRAME
task automatic test_host_stall();
  longint start;
  learn_tables(2, 1);
  u_model.latency_marking = 1;
  start = cycle + 10;
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 1500), 0, start, 700, 20000);

  // Ring and interlink frames take turns so that each finds its outputs idle
  for (int k = 0; k < 12; k++) begin
    send(PORT_A, ring_frame(PORT_A, node_mac(1), node_mac(2), take_seq(node_mac(2)), 60 + 5 * k), 0,
         start + 600 + 1600 * k);
    send(PORT_INTER, make_frame(
         UNKNOWN_2,
         proxy_mac(
             1
         ),
         latency_types[k%7] == 16'h0806 ? 60 : 60 + 12 * k,
         latency_types[k%7]
         ), 0, start + 1100 + 1600 * k);
  end
  wait_source_idle(PORT_A);
  if (source_pending(PORT_HOST) == 0) fail("host frame ended before the ring traffic");
endtask

// THREE MAXIMUM FRAMES AT A NEARLY FULL QUOTA
task automatic test_quota_three_max();
  longint start;
  learn_tables(1, 1);
  reg_write(`CRS_REG_QUOTA_NORM, 32'd80);
  set_ready(PORT_B, READY_NEVER);
  send(PORT_A, ring_frame(PORT_A, node_mac(1), node_mac(90), 16'd1, 1000));
  wait_source_idle(PORT_A);
  wait_cycles(300);
  start = cycle + 10;
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, node_mac(90), 16'd2, 1536), 0, start);
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 1536), 0, start);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 1536), 0, start);
  wait_source_idle(PORT_A);
  wait_source_idle(PORT_INTER);
  wait_source_idle(PORT_HOST);
  wait_cycles(500);
  set_ready(PORT_B, READY_LINE);
  u_model.queue_drops_allowed = 0;
  foreach (u_model.items[i]) if (u_model.items[i].out_port == PORT_B) u_model.items[i].optional = 1;
  expect_queue_drops = '{0, 1, 0, 0};
endtask

// PREDICTION MISMATCH
task automatic test_pred_mismatch();
  learn_tables(1, 1);
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 300, 16'h0800, 0, 0, 0, NET_ID, 0, 0, 0, -100
       ));
  drain();
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 300, 16'h0800, 0, 0, 0, NET_ID, 0, 0, 0, 100
       ));
  drain();
  send(PORT_INTER, make_frame(
       MCAST, proxy_mac(1), 400, 16'h86DD, 0, 0, 0, NET_ID, 1, 16'h0007, 0, -120));
  drain();
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 250, 16'h88B8, 0, 0, 0, NET_ID, 0, 0, 0, 60
       ));
  drain();
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 500, 16'h0800, 0, 0, 0, NET_ID, 0, 0, 0, -200
       ), 1);
  drain();
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 80));
endtask

// PROVISIONAL PROXY WITH A BAD FCS
task automatic test_proxy_bad_fcs();
  longint start;
  bit [47:0] x;
  x = node_mac(95);
  learn_tables(1, 1);
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, x, take_seq(x)));
  drain();
  start = cycle + 10;
  send(PORT_INTER, make_frame(UNKNOWN_2, x, 1000), 1, start);
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, x, take_seq(x), 100), 0, start + 500);
  send(PORT_B, ring_frame(PORT_B, MCAST, x, take_seq(x), 100), 0, start + 900);
  drain();
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, x, take_seq(x), 100));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 100));
endtask

// PROXY SEQUENCE AFTER RELEARNING
task automatic test_proxy_seq_seed();
  learn_tables(1, 0);
  reg_write(`CRS_REG_TICK, 32'd64);
  reg_write(`CRS_REG_PROXY_FORGET, 32'd20);
  for (int k = 0; k < 5; k++) send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60 + k));
  drain();
  for (int k = 0; k < 3; k++) send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(7), 70 + k));
  drain();
  for (int k = 0; k < 10; k++) send(PORT_HOST, make_frame(MCAST, OWN_MAC, 80 + k));
  drain();
  wait_cycles(64 * 20 * 10);
  u_model.forget_proxy(proxy_mac(7));
  for (int k = 0; k < 2; k++) send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(7), 90 + k));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(8), 96));
endtask

// REBOOT INTERVAL
task automatic test_reboot_interval();
  bit [31:0] status;
  longint released;
  longint ended;
  released = cycle;
  configure(0);
  reg_write(`CRS_REG_TICK, 32'd100);
  reg_write(`CRS_REG_REBOOT, 32'd40);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60));
  send(PORT_HOST, make_frame(UNKNOWN_1, OWN_MAC, 70));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 70));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 80));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 90));
  wait_cycles(800);
  reg_read(`CRS_REG_STATUS, status);
  if (status[1:0] != 2'b11) fail($sformatf("STATUS 0x%0h during the reboot interval", status));
  wait_ready(1000000);
  ended = cycle - released;
  $display("reboot interval ended %0d cycles after reset (40 ticks of 100 cycles)", ended);
  if (ended < 39 * 100) fail($sformatf("reboot interval ended after %0d cycles", ended));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 80));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(2), 90));
endtask

// REFUSED DIRECTION GIVEN BACK
task automatic test_refused_twin();
  bytes_t frame;
  learn_tables(1, 1);
  reg_write(`CRS_REG_QUOTA_NORM, 32'd25);
  set_ready(PORT_INTER, READY_NEVER);
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, node_mac(97), 16'd1, 1500));
  wait_source_idle(PORT_A);
  wait_cycles(200);
  u_model.refuse_next[PORT_A] = 4'b0100;
  frame = ring_frame(PORT_A, UNKNOWN_1, node_mac(97), 16'd2, 100);
  send(PORT_A, frame);
  wait_source_idle(PORT_A);
  wait_cycles(200);
  set_ready(PORT_INTER, READY_LINE);
  drain();
  send(PORT_B, twin_of(frame));
endtask

// REFUSED DIRECTIONS AND NOTED TWINS
// A record notes a twin only for the directions the twin wanted. In the first pair the twin on B
// has the interlink masked off by a rule, so the refused interlink copy loses nothing. In the
// second pair, from a new source and so ahead of any window, the twin wanted the interlink and
// one frame is lost.
task automatic test_twin_refused_dirs();
  bit [127:0] value;
  bit [127:0] mask;
  bytes_t in_window;
  bytes_t ahead;
  int unsigned losses;
  int unsigned discarded;
  learn_tables(1, 1);
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_B);
  match_sa(value, mask, node_mac(98));
  install_rule(0, value, mask, action_of(4'b1011));

  // Window of node 98 up to sequence 5, forward only
  send(PORT_A, ring_frame(PORT_A, node_mac(1), node_mac(98), 16'd5));
  drain();

  // Interlink queue full
  reg_write(`CRS_REG_QUOTA_NORM, 32'd25);
  set_ready(PORT_INTER, READY_NEVER);
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, node_mac(97), 16'd1, 1500));
  wait_source_idle(PORT_A);
  wait_cycles(200);
  losses = u_model.count[96+`CRS_EV_TWIN_LOSS];
  discarded = u_model.count[16*PORT_B+`CRS_EV_DUP_FWD];

  // In the window, twin wants forward only
  u_model.refuse_next[PORT_A] = 4'b0100;
  in_window = ring_frame(PORT_A, UNKNOWN_1, node_mac(98), 16'd3, 600);
  send_pair(PORT_A, in_window, 200);
  wait_source_idle(PORT_A);
  wait_source_idle(PORT_B);
  wait_cycles(200);
  if (u_model.count[16*PORT_B+`CRS_EV_DUP_FWD] != discarded + 1)
    fail("the twin in the window did not meet its pending record");
  if (u_model.count[96+`CRS_EV_TWIN_LOSS] != losses)
    fail("the model counted a loss for a refused direction that no twin noted");

  // New source, twin wants forward and interlink
  u_model.refuse_next[PORT_A] = 4'b0100;
  ahead = ring_frame(PORT_A, UNKNOWN_1, node_mac(99), 16'd1, 600);
  send_pair(PORT_A, ahead, 200);
  wait_source_idle(PORT_A);
  wait_source_idle(PORT_B);
  wait_cycles(200);
  if (u_model.count[96+`CRS_EV_TWIN_LOSS] != losses + 1)
    fail("the twin of the new source did not meet its pending record");

  // The refused interlink bit was given back, so a late copy still reaches the interlink
  set_ready(PORT_INTER, READY_LINE);
  drain();
  send(PORT_B, twin_of(ahead));
endtask

// REGISTERS
task automatic test_registers();
  bit [31:0] value;
  bit [31:0] resets[bit [11:0]];
  resets[`CRS_REG_ID] = `CRS_ID_VALUE;
  resets[`CRS_REG_VERSION] = `CRS_VERSION_VALUE;
  resets[`CRS_REG_MODE] = 32'h3;
  resets[`CRS_REG_MAC_LO] = 0;
  resets[`CRS_REG_MAC_HI] = 0;
  resets[`CRS_REG_NET_ID] = 0;
  resets[`CRS_REG_SUP_DA] = 0;
  resets[`CRS_REG_TICK] = 333000;
  resets[`CRS_REG_NODE_FORGET] = 60000;
  resets[`CRS_REG_HIST_FORGET] = 400;
  resets[`CRS_REG_PROXY_FORGET] = 60000;
  resets[`CRS_REG_REBOOT] = 500;
  resets[`CRS_REG_SUP_INTERVAL] = 2000;
  resets[`CRS_REG_MAXF_EXP] = 1536;
  resets[`CRS_REG_MAXF_NORM] = 1536;
  resets[`CRS_REG_QUOTA_EXP] = 64;
  resets[`CRS_REG_QUOTA_NORM] = 192;
  resets[`CRS_REG_IRQ_ENABLE] = 0;
  foreach (resets[address]) begin
    reg_read(address, value);
    if (value != resets[address])
      fail($sformatf(
           "register 0x%03h resets to 0x%0h, 0x%0h expected", address, value, resets[address]));
  end

  // Read-only and unmapped addresses
  reg_write(`CRS_REG_ID, 32'h12345678, 2'b10);
  reg_read(`CRS_REG_ID, value);
  if (value != `CRS_ID_VALUE) fail("write to ID changed it");
  reg_read(12'h0FC, value, 2'b10);
  if (value != 0) fail($sformatf("unmapped read returns 0x%0h", value));
  reg_write(12'h0FC, 32'h1, 2'b10);

  // Write and read back, unused bits read 0
  reg_write(`CRS_REG_SUP_DA, 32'hFFFF_FFA5);
  reg_read(`CRS_REG_SUP_DA, value);
  if (value != 32'h0000_00A5) fail($sformatf("SUP_DA reads 0x%0h", value));
  reg_write(`CRS_REG_QUOTA_EXP, 32'hFFFF_FFFF);
  reg_read(`CRS_REG_QUOTA_EXP, value);
  if (value != 32'h0000_01FF) fail($sformatf("QUOTA_EXP reads 0x%0h", value));
  reg_write(`CRS_REG_QUOTA_EXP, 32'd64);

  // Init done interrupt, enable and clear
  configure();
  reg_read(`CRS_REG_IRQ_STATUS, value);
  if (!value[`CRS_IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not set after the walk");
  if (irq) fail("irq high with nothing enabled");
  reg_write(`CRS_REG_IRQ_ENABLE, 32'h1 << `CRS_IRQ_INIT_DONE);
  wait_cycles(2);
  if (!irq) fail("irq low with INIT_DONE enabled and set");
  irq_cleared = 1;
  reg_write(`CRS_REG_IRQ_STATUS, 32'h1 << `CRS_IRQ_INIT_DONE);
  wait_cycles(2);
  reg_read(`CRS_REG_IRQ_STATUS, value);
  if (value[`CRS_IRQ_INIT_DONE]) fail("IRQ_STATUS.INIT_DONE not cleared by a write of one");
  if (irq) fail("irq still high after the clear");

  // Frames still pass after the accesses
  learn_tables(1, 1);
endtask

// RANDOM MIX
// The dense mix has no twins, because a queue that refuses a frame gives its
// history bit back and the model cannot tell which frames were refused.
task automatic test_random(bit dense = 0);
  bit [47:0] da;
  bit [47:0] sa;
  bytes_t frame;
  longint next[4];
  bit [15:0] types[10];
  int pick;
  types = '{
      16'h0800,
      16'h86DD,
      16'h0806,
      16'h88B8,
      16'h88BA,
      16'h88F7,
      16'h0100,
      16'h88CC,
      16'h9000,
      16'h0800
  };
  learn_tables(4, 4);
  u_model.queue_drops_allowed = dense;
  set_ready(PORT_HOST, READY_RANDOM, 60);
  g_port[0].u_source.noise = 1;
  g_port[1].u_source.noise = 1;
  g_port[2].u_source.noise = 1;
  g_port[3].u_source.noise = 1;
  if (dense) set_pace(PORT_HOST, PACE_FULL, 20);
  for (int p = 0; p < 4; p++) next[p] = cycle + 10 + $urandom_range(500);
  for (int k = 0; k < 150; k++) begin
    // Ring frame on A or B, often with its twin
    pick = $urandom_range(99);
    case ($urandom_range(
        5
    ))
      0: da = MCAST;
      1: da = UNKNOWN_1;
      2: da = node_mac(1 + $urandom_range(3));
      3: da = OWN_MAC;
      4: da = proxy_mac(1 + $urandom_range(3));
      default: da = BCAST;
    endcase
    sa = pick < 4 ? proxy_mac(1) : pick < 6 ? OWN_MAC : node_mac(1 + $urandom_range(7));
    begin
      int first;
      int length;
      first  = $urandom_range(1);
      length = 60 + $urandom_range(pick < 10 ? 1000 : 200);
      if (pick >= 90) frame = make_frame(da, sa, length, types[$urandom_range(9)]);
      else
        frame = ring_frame(
            first, da, sa, take_seq(sa), length, types[$urandom_range(9)], $urandom_range(9) == 0
        );
      if (pick >= 20 && pick < 90 && !dense) begin
        send(first, frame, 0, next[first]);
        send(1 - first, twin_of(frame), 0, next[first] + ($urandom_range(1) ? $urandom_range(20
             ) : $urandom_range(3000)));
      end else begin
        send(first, frame, pick >= 10 && pick < 14, next[first]);
      end
      next[first] += dense ? 100 + $urandom_range(300) : 400 + $urandom_range(1600);
    end

    // Interlink frame
    case ($urandom_range(
        3
    ))
      0: da = MCAST;
      1: da = UNKNOWN_2;
      2: da = OWN_MAC;
      default: da = node_mac(1 + $urandom_range(3));
    endcase
    pick = $urandom_range(9);
    send(PORT_INTER, make_frame(
         da,
         proxy_mac(
             1 + $urandom_range(3)
         ),
         types[pick] == 16'h0806 ? 60 : 60 + $urandom_range(
             400
         ),
         types[pick],
         0,
         0,
         0,
         NET_ID,
         $urandom_range(
             7) == 0
         ), $urandom_range(19) == 0, next[PORT_INTER]);
    next[PORT_INTER] += dense ? 100 + $urandom_range(400) : 600 + $urandom_range(2000);

    // Host frame
    if (k % 2 == 0) begin
      case ($urandom_range(
          3
      ))
        0: da = MCAST;
        1: da = node_mac(1 + $urandom_range(3));
        2: da = proxy_mac(1 + $urandom_range(3));
        default: da = UNKNOWN_1;
      endcase
      send(PORT_HOST, make_frame(
           da,
           $urandom_range(
               15
           ) == 0 ? FOREIGN : OWN_MAC,
           60 + $urandom_range(
               300
           ),
           types[$urandom_range(
               9)]
           ), $urandom_range(24) == 0, next[PORT_HOST], $urandom_range(3) == 0 ? 30 : -1,
           $urandom_range(200));
      next[PORT_HOST] += dense ? 200 + $urandom_range(600) : 1500 + $urandom_range(2000);
    end
  end
endtask

// PROXY TABLE FULL
task automatic test_proxy_full();
  longint start;
  learn_tables(1, 0);
  start = cycle + 10;
  for (int k = 0; k < 513; k++)
    send(PORT_INTER, make_frame(OWN_MAC, proxy_mac(1000 + k), 60), 0, start);
  drain();

  // Frames of every kind from a proxy come back and are removed
  for (int k = 0; k < 40; k++)
    send(k % 2 == 0 ? PORT_A : PORT_B, ring_frame(k % 2, MCAST, proxy_mac(1000 + 13 * k), 16'(k), 60
         ));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1000 + 512), 70));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1000 + 3), 70));
  send(PORT_A, ring_frame(PORT_A, MCAST, proxy_mac(1000 + 512), 16'd1, 60));
endtask

// NODE TABLE FULL
task automatic test_node_full();
  longint start;
  learn_tables(0, 1);
  start = cycle + 10;
  for (int k = 0; k < 257; k++)
    send(k % 2 == 0 ? PORT_A : PORT_B, ring_frame(k % 2, UNKNOWN_1, node_mac(300 + k), 16'd1, 60),
         0, start);
  drain();

  // A known node gets host frames on A and B only, the refused one also on the interlink
  send(PORT_HOST, make_frame(node_mac(300), OWN_MAC, 64));
  send(PORT_HOST, make_frame(node_mac(300 + 255), OWN_MAC, 64));
  send(PORT_HOST, make_frame(node_mac(300 + 256), OWN_MAC, 64));
  send(PORT_A, ring_frame(PORT_A, node_mac(300 + 256), node_mac(300 + 7), 16'd2, 64));
endtask

// SMOKE
task automatic test_smoke();
  learn_tables(1, 1);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(3), 16'd1));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60));
endtask

// RESET WITH THE SOURCES RUNNING
task automatic reset_held_round(int length);
  longint start;
  start = cycle + 10;
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(80), take_seq(node_mac(80)), 1200), 0, start);
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, node_mac(81), take_seq(node_mac(81)), 1100), 0, start);
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 1000), 0, start);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 1300), 0, start);
  random_traffic(2, start + 4000, 1500);
  wait_cycles(600 + $urandom_range(600));
  apply_reset_held(length);
  configure();
  drain();
  learn_tables(1, 1);
  random_traffic(3, cycle + 10, 1500);
  drain();
endtask

task automatic test_reset_sources_active();
  learn_tables(1, 1);
  random_traffic(2, cycle + 10, 1500);
  drain(200);
  reset_held_round(6);
  reset_held_round(1);
endtask

// REGISTER BYTE STROBES
function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
  bit [31:0] mask;
  for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
  return mask;
endfunction

task automatic test_registers_wstrb();
  bit [11:0] addresses[$];
  bit [31:0] fields[bit [11:0]];
  bit [31:0] current[bit [11:0]];
  bit [31:0] value;
  bit [31:0] data;
  bit [31:0] expected;
  bit [11:0] address;
  bit [3:0] strobe;

  // Field widths and the values left by bring-up
  fields[`CRS_REG_MODE] = 32'h0000_0003;
  fields[`CRS_REG_MAC_LO] = 32'hFFFF_FFFF;
  fields[`CRS_REG_MAC_HI] = 32'h0000_FFFF;
  fields[`CRS_REG_NET_ID] = 32'h0000_0007;
  fields[`CRS_REG_SUP_DA] = 32'h0000_00FF;
  fields[`CRS_REG_NODE_FORGET] = 32'h0000_FFFF;
  fields[`CRS_REG_HIST_FORGET] = 32'h0000_FFFF;
  fields[`CRS_REG_PROXY_FORGET] = 32'h0000_FFFF;
  fields[`CRS_REG_REBOOT] = 32'h0000_FFFF;
  fields[`CRS_REG_SUP_INTERVAL] = 32'h0000_FFFF;
  fields[`CRS_REG_MAXF_EXP] = 32'h0000_0FFF;
  fields[`CRS_REG_MAXF_NORM] = 32'h0000_0FFF;
  fields[`CRS_REG_QUOTA_EXP] = 32'h0000_01FF;
  fields[`CRS_REG_QUOTA_NORM] = 32'h0000_01FF;
  fields[`CRS_REG_IRQ_ENABLE] = 32'h0000_07FF;
  fields[`CRS_REG_TICK] = 32'hFFFF_FFFF;
  current[`CRS_REG_MODE] = 32'h3;
  current[`CRS_REG_MAC_LO] = OWN_MAC[31:0];
  current[`CRS_REG_MAC_HI] = {16'd0, OWN_MAC[47:32]};
  current[`CRS_REG_NET_ID] = {29'd0, NET_ID};
  current[`CRS_REG_SUP_DA] = 0;
  current[`CRS_REG_NODE_FORGET] = 60000;
  current[`CRS_REG_HIST_FORGET] = 400;
  current[`CRS_REG_PROXY_FORGET] = 60000;
  current[`CRS_REG_REBOOT] = 0;
  current[`CRS_REG_SUP_INTERVAL] = 2000;
  current[`CRS_REG_MAXF_EXP] = 1536;
  current[`CRS_REG_MAXF_NORM] = 1536;
  current[`CRS_REG_QUOTA_EXP] = 64;
  current[`CRS_REG_QUOTA_NORM] = 192;
  current[`CRS_REG_IRQ_ENABLE] = 0;
  current[`CRS_REG_TICK] = 333000;
  foreach (fields[a]) addresses.push_back(a);

  // Partial writes and reads at any byte offset
  foreach (addresses[r]) begin
    bit [31:0] original;
    original = current[addresses[r]];
    reg_read(addresses[r] | 12'($urandom_range(3)), value);
    if (value != original)
      fail($sformatf(
           "register 0x%03h reads 0x%08h before the test, 0x%08h expected",
           addresses[r],
           value,
           original
           ));
    for (int k = 0; k < 10; k++) begin
      strobe = k == 0 ? 4'b0000 : k < 5 ? 4'b0001 << (k - 1) : 4'($urandom);
      data   = $urandom;
      // Keep the supervision interval and the tick long, so that no supervision frame is sent
      if (addresses[r] == `CRS_REG_SUP_INTERVAL) data[15:14] = 2'b11;
      if (addresses[r] == `CRS_REG_TICK) data[23:16] = data[23:16] | 8'h01;
      address = addresses[r] | 12'($urandom_range(3));
      reg_write(address, data, 2'b00, strobe);
      expected = ((current[addresses[r]] & ~strobe_mask(strobe)) | (data & strobe_mask(strobe))) &
          fields[addresses[r]];
      current[addresses[r]] = expected;
      if (addresses[r] == `CRS_REG_IRQ_ENABLE) begin
        wait_cycles(3);
        if (irq != (expected[`CRS_IRQ_INIT_DONE] || expected[`CRS_IRQ_RX_ERROR]))
          fail($sformatf("irq %0b with IRQ_ENABLE 0x%02h and INIT_DONE, RX_ERROR set", irq, expected
               ));
      end
      reg_read(addresses[r] | 12'($urandom_range(3)), value);
      if (value != expected)
        fail($sformatf(
             "register 0x%03h reads 0x%08h after 0x%08h with wstrb %04b at 0x%03h, 0x%08h expected",
             addresses[r],
             value,
             data,
             strobe,
             address,
             expected
             ));
    end
    reg_write(addresses[r] | 12'($urandom_range(3)), original);
    current[addresses[r]] = original;
  end
  wait_cycles(3);
  if (irq) fail("irq high after IRQ_ENABLE was cleared");

  // Read-only and unmapped addresses refuse every strobe
  reg_write(`CRS_REG_ID | 12'd2, 32'hFFFF_FFFF, 2'b10, 4'b0100);
  reg_write(`CRS_REG_VERSION | 12'd1, 32'h0, 2'b10, 4'b0001);
  reg_write(`CRS_REG_STATUS | 12'd3, 32'h0, 2'b10, 4'b1000);
  reg_write(`CRS_REG_COUNTER + 12'd1, 32'hFFFF_FFFF, 2'b10, 4'b0011);
  reg_write(12'h0F1, 32'hFFFF_FFFF, 2'b10, 4'b0010);
  reg_read(`CRS_REG_ID | 12'd3, value);
  if (value != `CRS_ID_VALUE) fail($sformatf("ID reads 0x%08h at offset 3", value));
  reg_read(`CRS_REG_VERSION | 12'd2, value);
  if (value != `CRS_VERSION_VALUE) fail($sformatf("VERSION reads 0x%08h at offset 2", value));
  reg_read(`CRS_REG_STATUS | 12'd1, value);
  if (value != 32'h1) fail($sformatf("STATUS reads 0x%08h", value));
  reg_read(`CRS_REG_COUNTER + 12'd1 + 12'(4 * `CRS_EV_RX_TRUNC), value);
  if (value != u_model.count[`CRS_EV_RX_TRUNC])
    fail($sformatf(
         "RX_TRUNC[0] reads %0d at offset 1, model %0d", value, u_model.count[`CRS_EV_RX_TRUNC]));

  // Write one to clear, byte by byte
  reg_read(`CRS_REG_IRQ_STATUS | 12'd2, value);
  if (value != 32'h60) fail($sformatf("IRQ_STATUS 0x%08h before the clears, 0x60 expected", value));
  reg_write(`CRS_REG_IRQ_STATUS | 12'd1, 32'hFFFF_FFFF, 2'b00, 4'b1110);
  reg_read(`CRS_REG_IRQ_STATUS, value);
  if (value != 32'h60) fail($sformatf("IRQ_STATUS 0x%08h after a clear without byte 0", value));
  irq_cleared = 1;
  reg_write(`CRS_REG_IRQ_STATUS | 12'd3, 32'hFFFF_FF20, 2'b00, 4'b0001);
  reg_read(`CRS_REG_IRQ_STATUS | 12'd1, value);
  if (value != 32'h40) fail($sformatf("IRQ_STATUS 0x%08h after clearing RX_ERROR", value));
  reg_write(`CRS_REG_IRQ_STATUS, 32'h0000_0000, 2'b00, 4'b1111);
  reg_read(`CRS_REG_IRQ_STATUS, value);
  if (value != 32'h40) fail($sformatf("IRQ_STATUS 0x%08h after writing zeros", value));
  reg_write(`CRS_REG_IRQ_STATUS | 12'd2, 32'h0000_00FF, 2'b00, 4'b0001);
  reg_read(`CRS_REG_IRQ_STATUS, value);
  if (value != 32'h0) fail($sformatf("IRQ_STATUS 0x%08h after clearing every bit", value));

  // Frames still pass with the restored configuration
  learn_tables(1, 1);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 80));
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(3), 16'd1, 90));
endtask

// MODE WRITES UNDER TRAFFIC
// Headers from the margin before the write to its response may take either mode
task automatic set_mode_racing(bit [1:0] mode, int margin = 32);
  u_model.alt_ring_on = u_model.ring_on;
  u_model.alt_redbox_on = u_model.redbox_on;
  u_model.ring_on = mode[0];
  u_model.redbox_on = mode[1];
  u_model.mode_window = 1;
  wait_cycles(margin);
  reg_write(`CRS_REG_MODE, {30'd0, mode});
  u_model.mode_window = 0;
endtask

function automatic void mode_traffic(longint start);
  bit [47:0] ring_das [4];
  bit [47:0] inter_das[3];
  bit [47:0] host_das [4];
  bit [47:0] a;
  bit [47:0] b;
  ring_das = '{MCAST, UNKNOWN_1, proxy_mac(1), OWN_MAC};
  inter_das = '{UNKNOWN_2, MCAST, OWN_MAC};
  host_das = '{MCAST, node_mac(1), proxy_mac(1), UNKNOWN_1};
  a = node_mac(110);
  b = node_mac(111);
  send(PORT_A, ring_frame(
       PORT_A, ring_das[$urandom_range(3)], a, take_seq(a), 60 + $urandom_range(40)), 0, start);
  send(PORT_B, ring_frame(
       PORT_B, ring_das[$urandom_range(3)], b, take_seq(b), 60 + $urandom_range(40)), 0, start + 3);
  send(PORT_INTER, make_frame(
       inter_das[$urandom_range(
           2
       )],
       proxy_mac(
           1
       ),
       60 + $urandom_range(
           40
       ),
       $urandom_range(
           1) ? 16'h0800 : 16'h88CC
       ), 0, start + 6);
  send(PORT_HOST, make_frame(host_das[$urandom_range(3)], OWN_MAC, 60 + $urandom_range(40)), 0,
       start + 9);
endfunction

task automatic test_mode_mid_traffic();
  // Every ordered pair of modes once, starting from the reset mode
  bit [1:0] modes[17] = '{3, 0, 0, 1, 0, 2, 0, 3, 1, 1, 2, 1, 3, 2, 2, 3, 3};
  longint start;
  longint write_at;
  learn_tables(1, 1);
  for (int m = 1; m < 17; m++) begin
    start = cycle + 20;
    mode_traffic(start);
    mode_traffic(start + 1000);
    // Byte 23 comes about 61 cycles after byte 0 at line rate
    write_at = start - 11 + $urandom_range(60);
    while (cycle < write_at) @(posedge clk);
    set_mode_racing(modes[m]);
    while (cycle < start + 2200) @(posedge clk);
  end
  drain();
  if (u_model.eithers.size() == 0) fail("no frame met a mode write");
endtask

// CLASS MAXIMUM FRAME SIZE
task automatic test_oversize_class();
  longint start;
  learn_tables(1, 1);
  reg_write(`CRS_REG_MAXF_NORM, 32'd100);
  u_model.maxf_normal = 100;
  start = cycle + 10;
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(120), 16'd1, 60), 0, start);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(120), 16'd2, 100), 0, start + 1000);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(120), 16'd3, 200), 0, start + 2000);
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, node_mac(120), 16'd4, 600), 0, start + 3000);
  send(PORT_B, ring_frame(PORT_B, MCAST, node_mac(121), 16'd1, 300, 16'h0800, 1), 0, start + 500);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 200), 0, start + 600);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 90), 0, start + 4000);
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 300, 16'h88CC), 0, start + 1500);
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 60), 0, start + 5000);
  drain();

  // Back to the reset maximum, so that the same long frames pass whole
  reg_write(`CRS_REG_MAXF_NORM, 32'd1536);
  u_model.maxf_normal = 1536;
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(120), 16'd5, 600));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 200));
endtask

// PREDICTED INTERLINK FRAMES PAST THE CLASS MAXIMUM
// The IPv4 total length gives the prediction, which is the frame length plus prediction_adjust
function automatic bytes_t proxy_ipv4(bit [47:0] da, int length, int prediction_adjust = 0,
                                      bit vlan = 0);
  return make_frame(da, proxy_mac(1), length, 16'h0800, 0, 0, 0, NET_ID, vlan, 16'h6005, 0,
                    prediction_adjust);
endfunction

task automatic class_maximum_set(bit express, int bytes);
  drain();
  if (express) begin
    reg_write(`CRS_REG_MAXF_EXP, 32'(bytes));
    u_model.maxf_express = bytes;
  end else begin
    reg_write(`CRS_REG_MAXF_NORM, 32'(bytes));
    u_model.maxf_normal = bytes;
  end
endtask

// PRED_MISMATCH of A and B against the model once the outputs are quiet
task automatic check_mismatch_count(string step);
  bit [31:0] value;
  int expected;
  drain();
  for (int e = PORT_A; e <= PORT_B; e++) begin
    reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * e + `CRS_EV_PRED_MISMATCH)), value);
    expected = u_model.count[64+8*e+`CRS_EV_PRED_MISMATCH];
    if (value != expected)
      fail($sformatf("PRED_MISMATCH[%0d] = %0d after %s, model %0d", e, value, step, expected));
  end
endtask

// Back to back at line rate. Kept is what the reserved pages hold after the descriptor word.
task automatic class_maximum_burst(int kept);
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200));
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 1500));
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, kept));
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, kept + 1));
  send(PORT_INTER, proxy_ipv4(MCAST, 200));
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200, 0, 1));

  // Predicted at 90 bytes, so cut inside the kept bytes, and at 300 bytes, so never padded
  if (kept > 90) send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200, -110));
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200, 100));

  // Held until complete, so never sent to A and B
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 300, 16'h88CC));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 200));
  send(PORT_HOST, make_frame(UNKNOWN_2, OWN_MAC, 1500));
  check_mismatch_count($sformatf("the burst with %0d bytes kept", kept));
endtask

task automatic test_maxf_cut_normal();
  learn_tables(1, 1);
  class_maximum_set(0, 100);
  class_maximum_burst(124);
  class_maximum_set(0, 60);
  class_maximum_burst(60);

  // The reset maximum lets the same frames through whole
  class_maximum_set(0, 1536);
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200));
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 1500));
endtask

// Frames longer than their prediction, which ends at or past the bytes kept
task automatic test_maxf_cut_past_prediction();
  learn_tables(1, 1);
  class_maximum_set(0, 100);
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200, -50));
  check_mismatch_count("a 200-byte frame predicted at 150 with 124 bytes kept");
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 1500, -1376));
  check_mismatch_count("a 1,500-byte frame predicted at 124 with 124 bytes kept");
  class_maximum_set(0, 60);
  send(PORT_INTER, proxy_ipv4(UNKNOWN_1, 200, -110));
  check_mismatch_count("a 200-byte frame predicted at 90 with 60 bytes kept");
endtask

task automatic test_maxf_cut_express();
  bit [127:0] value;
  bit [127:0] mask;
  classifier_checks = 1;
  learn_tables(1, 1);

  // Everything from the interlink and the host is express
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_INTER);
  install_rule(0, value, mask, action_of(4'hF, 1));
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_HOST);
  install_rule(1, value, mask, action_of(4'hF, 1));

  // Ring frames stay normal and pass whole
  class_maximum_set(1, 60);
  class_maximum_burst(60);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(1), take_seq(node_mac(1)), 1500));
  class_maximum_set(1, 100);
  class_maximum_burst(124);
  send(PORT_A, ring_frame(PORT_A, MCAST, node_mac(1), take_seq(node_mac(1)), 1500));
endtask

// AGING OF HISTORY AND NODE ENTRIES
// One tick is 32 cycles, a history entry lives 20 ticks and a node 40.
task automatic test_aging();
  bit [47:0] s;
  bit [47:0] n;
  bytes_t frame;
  reg_write(`CRS_REG_SUP_INTERVAL, 32'd30000);
  reg_write(`CRS_REG_PROXY_FORGET, 32'd30000);
  reg_write(`CRS_REG_HIST_FORGET, 32'd20);
  reg_write(`CRS_REG_NODE_FORGET, 32'd40);
  reg_write(`CRS_REG_TICK, 32'd32);
  u_model.tick_cycles = 32;
  u_model.hist_forget = 20;
  u_model.node_forget = 40;
  s = node_mac(130);
  n = node_mac(131);

  // Repeated sequence number within the forget time is a duplicate
  frame = ring_frame(PORT_A, MCAST, s, 16'd1000);
  send(PORT_A, frame);
  send(PORT_A, frame, 0, cycle + 300);
  send(PORT_B, twin_of(frame), 0, cycle + 500);
  wait_source_idle(PORT_A);
  wait_source_idle(PORT_B);

  // After it the entry is gone and the same frame passes again
  wait_cycles(1500);
  send(PORT_A, frame);
  wait_source_idle(PORT_A);

  // A sequence far behind the old window is new once the entry is forgotten
  wait_cycles(1500);
  send(PORT_B, ring_frame(PORT_B, MCAST, s, 16'd10));
  send(PORT_A, ring_frame(PORT_A, MCAST, s, 16'd10), 0, cycle + 400);
  drain(300);

  // A ring node learned, then forgotten
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, n, 16'd1));
  wait_source_idle(PORT_B);
  wait_cycles(100);
  send(PORT_HOST, make_frame(n, OWN_MAC, 70));
  send(PORT_A, ring_frame(PORT_A, n, node_mac(132), 16'd1, 64), 0, cycle + 200);
  drain(200);
  wait_cycles(2500);
  send(PORT_HOST, make_frame(n, OWN_MAC, 72));
  send(PORT_A, ring_frame(PORT_A, n, node_mac(132), 16'd2, 66), 0, cycle + 200);
  drain(300);
endtask

// HOST FRAMES TO OUR OWN MAC
task automatic test_host_da_own();
  learn_tables(2, 1);
  send(PORT_HOST, make_frame(OWN_MAC, OWN_MAC, 60));
  send(PORT_HOST, make_frame(OWN_MAC, OWN_MAC, 100, 16'h86DD));
  send(PORT_HOST, make_frame(OWN_MAC, OWN_MAC, 300, 16'h88CC));
  send(PORT_HOST, make_frame(OWN_MAC, OWN_MAC, 80, 16'h0800, 0, 0, 0, NET_ID, 1));
  send(PORT_HOST, make_frame(OWN_MAC, OWN_MAC, 60, 16'h0806));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64));
  send(PORT_HOST, make_frame(OWN_MAC, FOREIGN, 64));
endtask

// HOST WAITS BETWEEN FRAMES
// Counts the cycles in which the host offers the first byte of a frame and tready is low. The
// specification allows one supervision frame of waiting between two host frames.
localparam int HOST_WAIT_MAX = 60;

bit host_wait_on;
bit host_wait_open;
int host_wait_now;
int host_wait_max;

initial host_wait_on = 0;

always @(posedge clk) begin
  if (!rst_n || !host_wait_on) begin
    host_wait_open = 0;
    host_wait_now  = 0;
  end else if (in_tvalid[PORT_HOST]) begin
    if (in_tready[PORT_HOST]) begin
      host_wait_open = !in_tlast[PORT_HOST];
      host_wait_now  = 0;
    end else if (!host_wait_open) begin
      host_wait_now++;
      if (host_wait_now > host_wait_max) host_wait_max = host_wait_now;
    end
  end
end

task automatic host_wait_start();
  host_wait_max = 0;
  host_wait_on  = 1;
endtask

task automatic host_wait_check();
  host_wait_on = 0;
  $display("host waited at most %0d cycles between frames", host_wait_max);
  if (host_wait_max > HOST_WAIT_MAX)
    fail($sformatf(
         "host waited %0d cycles between frames, at most %0d allowed", host_wait_max, HOST_WAIT_MAX
         ));
endtask

// HOST FRAMES BACK TO BACK
// The host sends at one byte a cycle with no gap, every frame to A, B and the interlink, and the
// host counters are read all the while. Lengths are whole words, or mostly not when odd is set.
localparam int HOST_BURST_FRAMES = 300;

function automatic int host_burst_length(bit odd);
  if (!odd) return 60;
  if ($urandom_range(3) == 0) return 4 * $urandom_range(6, 40);
  return 4 * $urandom_range(6, 40) + $urandom_range(1, 3);
endfunction

task automatic test_host_back_to_back(bit odd);
  longint start;
  for (int p = 0; p < 4; p++) set_ready(p, READY_ALWAYS);
  set_pace(PORT_HOST, PACE_FULL);
  host_wait_start();
  watch_start();
  start = cycle + 20;
  for (int k = 0; k < HOST_BURST_FRAMES; k++)
    send(PORT_HOST, make_frame(UNKNOWN_1, OWN_MAC, host_burst_length(odd)), $urandom_range(9) == 0,
         start);
  do begin
    watch_read(`CRS_EV_IN_BASE(PORT_HOST) + `CRS_EV_RX_FRAMES);
    watch_read(`CRS_EV_IN_BASE(PORT_HOST) + `CRS_EV_RX_BAD_FCS);
  end while (source_pending(
      PORT_HOST
  ) != 0);
  drain();
  watch_read(`CRS_EV_IN_BASE(PORT_HOST) + `CRS_EV_RX_FRAMES);
  watch_read(`CRS_EV_IN_BASE(PORT_HOST) + `CRS_EV_RX_BAD_FCS);
  watch_settle();
  $display("counter watch: %0d bounded reads, %0d with an open band", watch_checked, watch_open);
  host_wait_check();
endtask

// SHORT HOST FRAMES TO THE INTERLINK
task automatic test_host_short_inter();
  learn_tables(1, 1);
  send(PORT_HOST, make_frame(OWN_MAC, OWN_MAC, 40, 16'h0806));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 30, 16'h0806));
  send(PORT_HOST, make_frame(proxy_mac(1), OWN_MAC, 50));
endtask

// DROP REASONS THAT MEET
// Each frame meets two or more drop reasons, and only the first in the drop order is counted.
// Rules pick frames by EtherType: 0x9001 drops, 0x9002 keeps the interlink only, 0x9003 keeps
// A and B, 0x9004 polices with a policer never written, 0x9005 keeps no output, and 0x9006
// keeps the interlink and drops.
task automatic drop_order_rules();
  bit [127:0] value;
  bit [127:0] mask;
  bit [ 12:0] actions[6];
  actions = '{
      action_of(4'hF, 0, 0, 0, 1),
      action_of(4'b0100),
      action_of(4'b0011),
      action_of(4'hF, 0, 0, 0, 0, 1),
      action_of(4'b0000),
      action_of(4'b0100, 0, 0, 0, 1)
  };
  foreach (actions[k]) begin
    value = 0;
    mask  = 0;
    match_etype(value, mask, 16'h9001 + 16'(k));
    install_rule(k, value, mask, actions[k]);
  end
endtask

task automatic test_drop_order();
  bit     [127:0] value;
  bit     [127:0] mask;
  bit     [ 31:0] status;
  bit     [ 47:0] n;
  bit     [ 47:0] twin_source;
  bit     [ 47:0] police_source;
  bytes_t         frame;
  n = node_mac(140);
  twin_source = node_mac(141);
  police_source = node_mac(142);
  classifier_checks = 1;

  // Reboot interval, left running from reset
  apply_reset();
  configure(0);
  phase = "waiting for the init walk";
  do reg_read(`CRS_REG_STATUS, status); while (!status[0]);
  learn_tables(1, 1);
  drop_order_rules();
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64, 16'h9001));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64, 16'h9004));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 64, 16'h9003));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 64, 16'h9005));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 64));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 64, 16'h9001));
  drain();
  set_mode(0, 1);
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64, 16'h9001));
  send(PORT_HOST, make_frame(node_mac(1), FOREIGN, 64));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 64));
  drain();
  set_mode(1, 1);
  reg_write(`CRS_REG_REBOOT, 32'd0);
  wait_ready();

  // Ring on, interlink off: own frames whose DA gives the interlink only
  set_mode(1, 0);
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), OWN_MAC, 16'd11));
  send(PORT_A, ring_frame(PORT_A, MCAST, OWN_MAC, 16'd12));
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, OWN_MAC, 16'd13, 60, 16'h9002));
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), proxy_mac(1), 16'd14));
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, OWN_MAC, 16'd15));
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), OWN_MAC, 16'd16, 60, 16'h9001));
  send(PORT_B, ring_frame(PORT_B, proxy_mac(1), OWN_MAC, 16'd17, 60, 16'h9004));
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), n, take_seq(n)));
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), n, take_seq(n), 60, 16'h9004));
  send(PORT_B, make_frame(proxy_mac(1), OWN_MAC, 64));
  send(PORT_B, make_frame(MCAST, proxy_mac(1), 64));
  send(PORT_HOST, make_frame(proxy_mac(1), FOREIGN, 64));
  send(PORT_HOST, make_frame(MCAST, FOREIGN, 64));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 64, 16'h9002));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 64));
  send(PORT_A, make_frame(proxy_mac(1), OWN_MAC, 60, 16'h0800, 1, 16'd22, 0, NET_ID ^ 3'd1));
  send(PORT_A, make_frame(proxy_mac(1), OWN_MAC, 20));
  drain();

  // Ring off, interlink on
  set_mode(0, 1);
  send(PORT_A, ring_frame(PORT_A, MCAST, OWN_MAC, 16'd18));
  send(PORT_B, make_frame(MCAST, n, 60, 16'h0800, 1, take_seq(n), 1, NET_ID ^ 3'd1));
  send(PORT_HOST, make_frame(node_mac(1), FOREIGN, 20));
  send(PORT_B, ring_frame(PORT_B, MCAST, n, take_seq(n), 60, 16'h9001));
  send(PORT_HOST, make_frame(node_mac(1), FOREIGN, 64));
  send(PORT_HOST, make_frame(proxy_mac(1), FOREIGN, 64));
  send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 64, 16'h9004));
  send(PORT_INTER, make_frame(proxy_mac(1), proxy_mac(1), 64));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 64, 16'h9001));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 64, 16'h9001));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 64, 16'h9003));
  drain();

  // Both on: removal and SA checks ahead of the classifier
  set_mode(1, 1);
  send(PORT_A, ring_frame(PORT_A, MCAST, OWN_MAC, 16'd19, 60, 16'h9001));
  send(PORT_B, ring_frame(PORT_B, MCAST, OWN_MAC, 16'd20, 60, 16'h9005));
  send(PORT_A, ring_frame(PORT_A, MCAST, proxy_mac(1), 16'd21, 60, 16'h9004));
  send(PORT_HOST, make_frame(MCAST, FOREIGN, 64, 16'h9001));
  send(PORT_HOST, make_frame(MCAST, FOREIGN, 64, 16'h9005));
  send(PORT_INTER, make_frame(proxy_mac(1), proxy_mac(1), 64, 16'h9001));
  send(PORT_A, ring_frame(PORT_A, MCAST, n, take_seq(n), 60, 16'h9005));
  send(PORT_B, ring_frame(PORT_B, MCAST, n, take_seq(n), 60, 16'h9006));
  send(PORT_A, make_frame(MCAST, n, 60, 16'h9001, 1, take_seq(n), 0, NET_ID ^ 3'd1));
  drain();

  // Classifier drop and policer ahead of duplicate discard and the window
  value = 0;
  mask  = 0;
  match_sa(value, mask, twin_source);
  match_ingress(value, mask, PORT_B);
  install_rule(6, value, mask, action_of(4'hF, 0, 0, 0, 1));
  value = 0;
  mask  = 0;
  match_sa(value, mask, police_source);
  match_ingress(value, mask, PORT_B);
  install_rule(7, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  frame = ring_frame(PORT_A, MCAST, twin_source, 16'd500);
  send_pair(PORT_A, frame, 600);
  drain();
  send(PORT_B, ring_frame(PORT_B, MCAST, twin_source, 16'd100));
  send(PORT_A, ring_frame(PORT_A, MCAST, twin_source, 16'd101));
  send_pair(PORT_A, ring_frame(PORT_A, MCAST, police_source, 16'd40), 600);
endtask

task automatic run_test(string name, output bit found);
  found = 1;
  case (name)
    "smoke": test_smoke();
    "registers": test_registers();
    "rules_ring": test_rules_ring();
    "rules_inter": test_rules_inter();
    "rules_host": test_rules_host();
    "modes": test_modes();
    "duplicates": test_duplicates();
    "twins_far": test_twins_far();
    "twins_same_cycle": test_twins_same_cycle();
    "errors": test_errors();
    "latency_ring": test_latency_ring();
    "latency_inter_ring": test_latency_inter_ring();
    "line_rate_all": test_line_rate_all();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_marker": test_reset_marker();
    "host_stall": test_host_stall();
    "quota_three_max": test_quota_three_max();
    "pred_mismatch": test_pred_mismatch();
    "proxy_bad_fcs": test_proxy_bad_fcs();
    "proxy_seq_seed": test_proxy_seq_seed();
    "reboot_interval": test_reboot_interval();
    "refused_twin": test_refused_twin();
    "twin_refused_dirs": test_twin_refused_dirs();
    "random": test_random();
    "random_dense": test_random(1);
    "proxy_full": test_proxy_full();
    "node_full": test_node_full();
    "reset_sources_active": test_reset_sources_active();
    "registers_wstrb": test_registers_wstrb();
    "mode_mid_traffic": test_mode_mid_traffic();
    "oversize_class": test_oversize_class();
    "maxf_cut_normal": test_maxf_cut_normal();
    "maxf_cut_express": test_maxf_cut_express();
    "maxf_cut_past_prediction": test_maxf_cut_past_prediction();
    "express_short_pred": test_express_short_pred();
    "aging": test_aging();
    "host_da_own": test_host_da_own();
    "host_short_inter": test_host_short_inter();
    "host_back_to_back": test_host_back_to_back(0);
    "host_back_to_back_odd": test_host_back_to_back(1);
    "register_header": test_register_header();
    "csr_commands": test_csr_commands();
    "drop_order": test_drop_order();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
