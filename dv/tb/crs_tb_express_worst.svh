// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// EXPRESS LATENCY AT THE WORST CASE
// The host output is kept busy with 1,536-byte normal frames from A, B and the interlink, and
// drains at line rate with 24 byte times after every frame, as a MAC does. The three express flows
// then send their whole buckets at once, timed so that their first byte 23 comes just after the
// output has chosen its next normal frame. Every express frame then waits for that whole normal
// frame and for the others' bursts, which are the terms of D_i. One flow starts a few cycles late
// in each round, so that its last frame is the last one served.
localparam int WORST_ROUNDS = 3;
localparam int WORST_MAXF = 60;  // one page per express frame
localparam int WORST_FRAME = 60;
localparam int WORST_WIRE = WORST_FRAME + 24;
localparam int WORST_BURST = 12;  // frames each bucket passes
localparam int WORST_SIGMA = (WORST_BURST - 1) * WORST_WIRE + 1;  // the last frame passes at 1 byte
localparam int WORST_RHO = 328;  // 0.005 byte per cycle
localparam int WORST_NORMAL = 1536;
localparam int WORST_NORMAL_FRAMES = 4;  // per input and round
localparam int WORST_NORMAL_CYCLES = (WORST_NORMAL + 24) * 8 / 3;  // one normal frame at the output
localparam int WORST_TRIGGER_BEAT = 1400;
localparam int WORST_BYTE23 = 62;  // from a source's start to its byte 23 accepted
localparam int WORST_LEAD = 4;  // byte 23 after the choice of the normal frame
localparam int WORST_LATE = 8;  // start of the flow that goes last
localparam int WORST_OPEN = 48;  // most cycles from the choice to the first byte 23 of a round
localparam bit [15:0] WORST_TYPE = 16'h88B8;

bit worst_case;
int worst_lead;
int worst_late;
longint worst_start[WORST_ROUNDS];  // first express source start of each round
longint worst_end[WORST_ROUNDS];
int worst_late_flow[WORST_ROUNDS];

initial begin
  worst_case = 0;
  if (!$value$plusargs("worst_lead=%d", worst_lead)) worst_lead = WORST_LEAD;
  if (!$value$plusargs("worst_late=%d", worst_late)) worst_late = WORST_LATE;
end

function automatic bit [47:0] worst_source(int flow, bit express);
  if (flow == 2) return proxy_mac(20 + express);
  return node_mac(60 + 2 * flow + express);
endfunction

function automatic bytes_t worst_normal_frame(int flow);
  return make_frame(OWN_MAC, worst_source(flow, 0), WORST_NORMAL);
endfunction

function automatic bytes_t worst_express_frame(int flow);
  bit [47:0] source;
  source = worst_source(flow, 1);
  if (flow == 2) return make_frame(OWN_MAC, source, WORST_FRAME, WORST_TYPE);
  return ring_frame(flow, OWN_MAC, source, take_seq(source), WORST_FRAME, WORST_TYPE);
endfunction

// Every bucket full again before a round
task automatic worst_policers();
  for (int f = 0; f < 3; f++) install_policer(f, WORST_SIGMA, WORST_RHO, LINE_RATE);
endtask

task automatic worst_setup();
  bit [127:0] value;
  bit [127:0] mask;
  express_flow_t flow;
  int pages;
  int reserved;
  classifier_checks = 1;
  worst_case = 1;
  u_model.queue_drops_allowed = 1;
  set_ready(PORT_HOST, READY_WIRE);

  express_maxf = WORST_MAXF;
  reg_write(`CRS_REG_MAXF_EXP, 32'(WORST_MAXF));
  u_model.maxf_express = WORST_MAXF;
  express_quota = u_model.quota_express;

  // One policed express rule per input, to the host output only
  express_flows.delete();
  for (int f = 0; f < 3; f++) begin
    value = 0;
    mask  = 0;
    match_ingress(value, mask, f);
    match_etype(value, mask, WORST_TYPE);
    install_rule(f, value, mask, action_of(4'b1000, 1, 0, 0, 0, 1));
    flow.rule = f;
    flow.port = f;
    flow.inputs = 1;
    flow.sigma = real'(WORST_SIGMA);
    flow.rho = real'(WORST_RHO) / 65536.0;
    flow.peak = real'(LINE_RATE) / 65536.0;
    flow.frame_wire = WORST_WIRE;
    flow.name = f == 0 ? "ring A" : f == 1 ? "ring B" : "interlink";
    express_flow_limits(flow, WORST_MAXF, WORST_FRAME, 0);
    express_flows.push_back(flow);
  end
  express_bounds();

  pages = express_backlog_pages();
  reserved = (4 + WORST_MAXF + 63) / 64;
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
endtask

// Waits for the host output to reach beat WORST_TRIGGER_BEAT of a frame, and returns the cycle
// its last beat is due at line rate
task automatic worst_wait_trigger(output longint last_due);
  longint limit;
  limit = cycle + 4 * WORST_NORMAL_CYCLES;
  phase = "waiting for a normal frame at the host output";
  do begin
    @(posedge clk);
    if (cycle > limit) begin
      fail("express_worst: the host output sent no normal frame to time the bursts against");
      last_due = cycle;
      return;
    end
  end while (g_port[3].u_sink.current_bytes.size() != WORST_TRIGGER_BEAT);
  last_due = cycle + ((WORST_NORMAL - WORST_TRIGGER_BEAT) * 8 + 2) / 3;
endtask

task automatic worst_round(int round);
  longint start;
  longint last_due;
  longint burst_start;

  // Normal load at three times the output's rate, so that its queue stays full
  start = cycle + 10;
  for (int k = 0; k < WORST_NORMAL_FRAMES; k++)
    for (int f = 0; f < 3; f++) send(f, worst_normal_frame(f), 0, start);
  for (int f = 0; f < 3; f++) wait_source_idle(f);

  // Every bucket's worth at once, just after the output chooses its next normal frame
  worst_wait_trigger(last_due);
  burst_start = last_due + worst_lead - WORST_BYTE23;
  worst_late_flow[round] = round % 3;
  worst_start[round] = burst_start;
  for (int f = 0; f < 3; f++)
    for (int k = 0; k <= WORST_BURST; k++)
      send(f, worst_express_frame(f), 0,
           burst_start + (f == worst_late_flow[round] ? worst_late : 0));
  drain();
  worst_end[round] = cycle;
endtask

task automatic test_express_worst();
  learn_tables(0, 0);
  worst_setup();
  for (int round = 0; round < WORST_ROUNDS; round++) begin
    worst_policers();
    worst_round(round);
  end
endtask

// FINAL CHECKS
// Each round must have built the case: the frame ahead of its first express frame at the host
// output is a 1,536-byte normal frame, chosen before the first byte 23 of the round and no more
// than WORST_OPEN cycles before it. Every flow must then come within one normal frame of its D_i,
// so that one more normal frame ahead of an express frame would break the bound.
function automatic void worst_round_check(int round);
  longint firsts[$];
  longint lasts[$];
  int epochs[$];
  int item_at[longint];
  int first_out;
  int earliest;
  int count;
  longint choice;
  longint worst[3];
  output_frame_times(PORT_HOST, firsts, lasts, epochs);
  first_out = -1;
  earliest = -1;
  count = 0;
  foreach (worst[f]) worst[f] = -1;
  foreach (u_model.items[i]) begin
    if (!u_model.items[i].matched || u_model.items[i].out_port != PORT_HOST) continue;
    if (u_model.items[i].epoch != u_model.resets) continue;
    item_at[u_model.items[i].out_first] = i;
    if (!u_model.items[i].express || u_model.items[i].rule < 0) continue;
    if (u_model.items[i].in_first < worst_start[round] || u_model.items[i].in_first > worst_end[round])
      continue;
    count++;
    if (earliest < 0 || u_model.items[i].in_header < u_model.items[earliest].in_header)
      earliest = i;
    if (first_out < 0 || u_model.items[i].out_first < u_model.items[first_out].out_first)
      first_out = i;
    if (u_model.items[i].out_first - u_model.items[i].in_first > worst[u_model.items[i].rule])
      worst[u_model.items[i].rule] = u_model.items[i].out_first - u_model.items[i].in_first;
  end
  if (count != 3 * WORST_BURST) begin
    fail($sformatf(
         "express_worst round %0d: %0d express frames out, %0d sent", round, count, 3 * WORST_BURST
         ));
    return;
  end

  for (int k = 2; k < firsts.size(); k++) begin
    int ahead;
    if (firsts[k] != u_model.items[first_out].out_first) continue;
    if (!item_at.exists(firsts[k-1])) begin
      fail($sformatf(
           "express_worst round %0d: the frame ahead of the first express frame is unknown", round
           ));
      return;
    end
    ahead  = item_at[firsts[k-1]];
    choice = lasts[k-2];
    $display(
        "express_worst round %0d: normal frame chosen at %0d, first express byte 23 %0d cycles later, that frame out from %0d to %0d, first express frame out at %0d, last flow %s",
        round, choice, u_model.items[earliest].in_header - choice, firsts[k-1], lasts[k-1],
        firsts[k], express_flows[worst_late_flow[round]].name);
    if (u_model.items[ahead].express || u_model.items[ahead].data.size() != WORST_NORMAL)
      fail($sformatf(
           "express_worst round %0d: the frame ahead of the first express frame is not a %0d-byte normal frame",
           round,
           WORST_NORMAL
           ));
    if (u_model.items[earliest].in_header <= choice ||
        u_model.items[earliest].in_header > choice + WORST_OPEN)
      fail($sformatf(
           "express_worst round %0d: first express byte 23 at %0d, the normal frame ahead chosen at %0d, so the worst case was not built",
           round,
           u_model.items[earliest].in_header,
           choice
           ));
    for (int f = 0; f < 3; f++)
    $display(
        "express_worst round %0d: flow %s measured max %0d cycles",
        round,
        express_flows[f].name,
        worst[f]
    );
    return;
  end
  fail($sformatf("express_worst round %0d: no frame before the first express frame", round));
endfunction

function automatic void check_express_worst();
  longint worst  [3];
  longint margin;
  if (!worst_case) return;
  for (int round = 0; round < WORST_ROUNDS; round++) worst_round_check(round);

  foreach (worst[f]) worst[f] = -1;
  foreach (u_model.items[i]) begin
    if (!u_model.items[i].matched || !u_model.items[i].express || u_model.items[i].rule < 0)
      continue;
    if (u_model.items[i].out_first - u_model.items[i].in_first > worst[u_model.items[i].rule])
      worst[u_model.items[i].rule] = u_model.items[i].out_first - u_model.items[i].in_first;
  end
  for (int f = 0; f < 3; f++) begin
    margin = longint'($floor(express_flows[f].bound)) - worst[f];
    $display("EXPRESS_WORST flow %s measured max %0d cycles, bound D %0d cycles, margin %0d",
             express_flows[f].name, worst[f], longint'($floor(express_flows[f].bound)), margin);
    if (real'(worst[f]) > express_flows[f].bound)
      fail($sformatf(
           "express_worst: flow %s measured max %0d cycles over its bound D of %0.1f, so an express frame waited longer than the bound allows",
           express_flows[f].name,
           worst[f],
           express_flows[f].bound
           ));
    else if (margin >= WORST_NORMAL_CYCLES)
      fail($sformatf(
           "express_worst: flow %s margin %0d cycles, so one more normal frame of %0d cycles would go unseen",
           express_flows[f].name,
           margin,
           WORST_NORMAL_CYCLES
           ));
  end

  // No normal frame while an express frame is queued
  check_priority_output(PORT_HOST);
  $display("output %0d: %0d choices, %0d with express surely queued", PORT_HOST,
           priority_choices[PORT_HOST], priority_decided[PORT_HOST]);
  if (priority_decided[PORT_HOST] < WORST_ROUNDS * 3 * WORST_BURST)
    fail($sformatf(
         "express_worst: %0d choices at the host output with express surely queued, %0d wanted",
         priority_decided[PORT_HOST],
         WORST_ROUNDS * 3 * WORST_BURST
         ));
endfunction

// TEST SELECTION
task automatic run_express_test(string name, output bit found);
  found = 1;
  case (name)
    "express_worst": test_express_worst();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
