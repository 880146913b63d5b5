// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// EXPRESS FRAMES SHORTER THAN THEIR PREDICTION
// Twelve 60-byte interlink frames claim an IPv4 total length of 1,486, so each cuts through to A
// with a prediction of 1,500 bytes. Four ring frames from B then share the express queue of A.
localparam int SHORT_MAXF = 60;  // one page per express frame
localparam int SHORT_LENGTH = 60;
localparam int SHORT_PREDICTION = 1500;
localparam int SHORT_TAG = 6;
localparam int SHORT_FRAMES = 12;
localparam int SHORT_RING_FRAMES = 4;
localparam int SHORT_RING_START = 2700;  // cycles after the first interlink frame
localparam int SHORT_RING_SPACING = 600;
localparam int SHORT_SIGMA = 925;
localparam int SHORT_RHO = 328;  // 0.005 byte per cycle
localparam bit [15:0] SHORT_RING_TYPE = 16'h88F7;

bytes_t short_inter_sent[$];
bytes_t short_ring_sent[$];
int short_inter_index;  // first burst frame in the interlink source's record
int short_ring_index;
longint short_start;

function automatic bit [47:0] short_sa(bytes_t frame);
  bit [47:0] sa;
  for (int i = 0; i < 6; i++) sa[8*(5-i)+:8] = frame[6+i];
  return sa;
endfunction

function automatic void short_flow(int rule, int port, string name, bit gains_tag);
  express_flow_t flow;
  flow.rule = rule;
  flow.port = port;
  flow.inputs = 1;
  flow.sigma = real'(SHORT_SIGMA);
  flow.rho = real'(SHORT_RHO) / 65536.0;
  flow.peak = real'(LINE_RATE) / 65536.0;
  flow.frame_wire = SHORT_LENGTH + 24 + (gains_tag ? SHORT_TAG : 0);
  flow.name = name;
  express_flow_limits(flow, SHORT_MAXF, SHORT_LENGTH, gains_tag);
  express_flows.push_back(flow);
endfunction

// Frames that full buckets pass out of count frames of wire bytes each, one every period cycles.
// A check passes when both levels are above zero. The refill phase and the check and debit delays
// move a level by up to 140 cycles of its rate, and a level that close to zero cannot be called.
function automatic int short_passed(int count, int wire_bytes, real period);
  real level[2];
  real rate[2];
  real depth[2];
  int passed;
  depth = '{real'(SHORT_SIGMA), 1566.0};
  rate = '{real'(SHORT_RHO) / 65536.0, real'(LINE_RATE) / 65536.0};
  level = depth;
  passed = 0;
  for (int k = 0; k < count; k++) begin
    for (int b = 0; b < 2; b++)
      if (level[b] > -140.0 * rate[b] && level[b] <= 140.0 * rate[b])
        fail($sformatf("policer level %0.2f at frame %0d is too close to zero to call", level[b],
                       k));
    if (level[0] > 0.0 && level[1] > 0.0) begin
      passed++;
      for (int b = 0; b < 2; b++) level[b] -= real'(wire_bytes);
    end
    for (int b = 0; b < 2; b++) begin
      level[b] += rate[b] * period;
      if (level[b] > depth[b]) level[b] = depth[b];
    end
  end
  return passed;
endfunction

task automatic test_express_short_pred();
  bit [127:0] value;
  bit [127:0] mask;
  bit [47:0] proxy;
  bit [47:0] node;
  bytes_t frame;
  int pages;
  int reserved;
  proxy = proxy_mac(40);
  node  = node_mac(40);
  classifier_checks = 1;
  set_mode(1, 1);
  reg_write(`CRS_REG_NET_ID, 32'd0);
  u_model.net_id = 0;
  set_ready(PORT_A, READY_ALWAYS);

  // Proxy learned before any rule
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy, SHORT_LENGTH));
  drain();

  reg_write(`CRS_REG_MAXF_EXP, 32'(SHORT_MAXF));
  u_model.maxf_express = SHORT_MAXF;
  express_maxf = SHORT_MAXF;
  express_quota = u_model.quota_express;

  // Interlink IPv4 and ring PTP, each express and policed, to A only
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h0800);
  match_ingress(value, mask, PORT_INTER);
  install_rule(0, value, mask, action_of(4'b0001, 1, 0, 0, 0, 1));
  install_policer(0, SHORT_SIGMA, SHORT_RHO, LINE_RATE);
  value = 0;
  mask  = 0;
  match_etype(value, mask, SHORT_RING_TYPE);
  match_ingress(value, mask, PORT_B);
  install_rule(1, value, mask, action_of(4'b0001, 1, 0, 0, 0, 1));
  install_policer(1, SHORT_SIGMA, SHORT_RHO, LINE_RATE);

  // D of each flow, with M_i of one page for both
  express_flows.delete();
  short_flow(0, PORT_INTER, "interlink", 1);
  short_flow(1, PORT_B, "ring B", 0);
  express_bounds();
  pages = express_backlog_pages();
  reserved = (4 + SHORT_MAXF + 63) / 64;
  $display("express backlog %0d pages, quota %0d less %0d reserved", pages, express_quota,
           reserved);
  if (pages >= express_quota - reserved)
    fail("the express flow set does not fit the express quota");
  foreach (express_flows[f]) begin
    $display("express flow %0d (%s): s_i %0.1f, M_i %0.0f, r_i %0.3f, g_i %0.4f, D_i %0.1f", f,
             express_flows[f].name, express_flows[f].burst, express_flows[f].work,
             express_flows[f].input_rate, express_flows[f].service, express_flows[f].bound);
    if (express_flows[f].service <= express_flows[f].rho)
      fail($sformatf("express flow %0d has g_i at or below its rho", f));
  end

  // Interlink burst at line rate, ring frames after it
  short_start = cycle + 20;
  short_inter_index = g_port[2].u_source.sent_first_cycle.size();
  short_ring_index = g_port[1].u_source.sent_first_cycle.size();
  short_inter_sent.delete();
  short_ring_sent.delete();
  for (int k = 0; k < SHORT_FRAMES; k++) begin
    frame = make_frame(UNKNOWN_2, proxy, SHORT_LENGTH, 16'h0800, 0, 0, 0, NET_ID, 0, 16'h6005, 0,
                       SHORT_PREDICTION - SHORT_LENGTH);
    short_inter_sent.push_back(frame);
    send(PORT_INTER, frame, 0, short_start);
  end
  for (int k = 0; k < SHORT_RING_FRAMES; k++) begin
    frame = make_frame(UNKNOWN_1, node, SHORT_LENGTH, SHORT_RING_TYPE, 1, take_seq(node), 1, 3'd0);
    short_ring_sent.push_back(frame);
    send(PORT_B, frame, 0, short_start + SHORT_RING_START + SHORT_RING_SPACING * k);
  end
  drain();
  short_check(proxy, node);
endtask

// Index of the burst frame that an output frame carries, or -1. An interlink frame is compared
// with its tag left out.
function automatic int short_source(bytes_t out, bit from_inter);
  bytes_t sent[$];
  int skip;
  bit same;
  sent = from_inter ? short_inter_sent : short_ring_sent;
  skip = from_inter ? SHORT_TAG : 0;
  foreach (sent[k]) begin
    if (out.size() < sent[k].size() + skip) continue;
    same = 1;
    foreach (sent[k][i]) if (out[i < 12 ? i : i + skip] != sent[k][i]) same = 0;
    if (same) return k;
  end
  return -1;
endfunction

task automatic short_check(bit [47:0] proxy, bit [47:0] node);
  bytes_t frames[$];
  bit errors[$];
  longint firsts[$];
  int epochs[$];
  bit [31:0] value;
  int want[2];
  int seen[2];
  int shortest[2];
  int longest[2];
  longint worst[2];
  int wire_bytes[2];
  int out_length[2];
  int flow;
  int source;
  longint latency;

  // Frame sizes at A from Egress editing, and the frames each policer passes
  out_length = '{SHORT_LENGTH + SHORT_TAG, SHORT_LENGTH};
  wire_bytes = '{out_length[0] + 24, out_length[1] + 24};
  want[0] = short_passed(SHORT_FRAMES, wire_bytes[0], real'(SHORT_LENGTH + 24) * 8.0 / 3.0);
  want[1] = short_passed(SHORT_RING_FRAMES, wire_bytes[1], real'(SHORT_RING_SPACING));

  collect(PORT_A, frames, errors, firsts, epochs);
  for (int f = 0; f < 2; f++) begin
    seen[f] = 0;
    worst[f] = -1;
    shortest[f] = -1;
    longest[f] = -1;
  end
  foreach (frames[f]) begin
    if (epochs[f] != u_model.resets || firsts[f] < short_start) continue;
    if (short_sa(frames[f]) == proxy) flow = 0;
    else if (short_sa(frames[f]) == node) flow = 1;
    else continue;
    source = short_source(frames[f], flow == 0);
    if (source < 0) begin
      fail($sformatf("A sent a %s frame of %0d bytes that was never sent", express_flows[flow].name,
                     frames[f].size()));
      continue;
    end
    if (flow == 0)
      latency = firsts[f] - g_port[2].u_source.sent_first_cycle[short_inter_index+source];
    else latency = firsts[f] - g_port[1].u_source.sent_first_cycle[short_ring_index+source];
    seen[flow]++;
    if (latency > worst[flow]) worst[flow] = latency;
    if (shortest[flow] < 0 || frames[f].size() < shortest[flow]) shortest[flow] = frames[f].size();
    if (frames[f].size() > longest[flow]) longest[flow] = frames[f].size();

    if (frames[f].size() != out_length[flow])
      fail($sformatf("%s frame %0d left A as %0d bytes, %0d expected", express_flows[flow].name,
                     source, frames[f].size(), out_length[flow]));
    if (real'(frames[f].size() + 24) > express_flows[flow].work)
      fail($sformatf("%s frame %0d took %0d wire bytes at A, over M_i of %0.0f",
                     express_flows[flow].name, source, frames[f].size() + 24,
                     express_flows[flow].work));
    if (errors[f] != (flow == 0))
      fail($sformatf("%s frame %0d left A with tuser %0d", express_flows[flow].name, source,
                     errors[f]));
  end

  for (int f = 0; f < 2; f++) begin
    $display("EXPRESS_SHORT_PRED flow %s: %0d frames at A (%0d to %0d bytes), measured max %0d cycles, bound D %0d cycles",
             express_flows[f].name, seen[f], shortest[f], longest[f], worst[f],
             longint'($floor(express_flows[f].bound)));
    if (seen[f] != want[f])
      fail($sformatf("%0d %s frames at A, %0d passed by the policer", seen[f],
                     express_flows[f].name, want[f]));
    if (real'(worst[f]) > express_flows[f].bound)
      fail($sformatf("%s frames left A up to %0d cycles after their byte 0, over D of %0.1f",
                     express_flows[f].name, worst[f], express_flows[f].bound));
  end

  // One mismatch per interlink frame that reached A
  reg_read(12'(`CRS_REG_COUNTER + 4 * (`CRS_EV_OUT_BASE(PORT_A) + `CRS_EV_PRED_MISMATCH)), value);
  $display("PRED_MISMATCH[0] %0d, model %0d, interlink frames passed %0d", value,
           u_model.count[`CRS_EV_OUT_BASE(PORT_A)+`CRS_EV_PRED_MISMATCH], want[0]);
  if (value != want[0])
    fail($sformatf("PRED_MISMATCH[0] = %0d, %0d interlink frames passed", value, want[0]));
  if (u_model.count[`CRS_EV_OUT_BASE(PORT_A)+`CRS_EV_PRED_MISMATCH] != want[0])
    fail($sformatf("the model counts %0d PRED_MISMATCH at A, %0d interlink frames passed",
                   u_model.count[`CRS_EV_OUT_BASE(PORT_A)+`CRS_EV_PRED_MISMATCH], want[0]));
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
