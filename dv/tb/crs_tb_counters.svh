// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// COUNTER WATCH
// Every change of a model counter is logged at the cycle of the port handshake that caused it. A
// read accepted at least the specification's bound after that handshake must include the change,
// and a read accepted before it must not. Output counters are taken from the beats seen at the
// outputs instead of the model.
localparam int WATCH_WORDS = `CRS_EV_N + 3 * `CRS_RULES;  // event counters, then rule words
localparam int WINDOW_HEADER = 64;  // byte 23 at the input
localparam int WINDOW_END = 96;  // last beat at the input
localparam int WINDOW_SUP = 256;  // last beat of a supervision frame at A or B
localparam int WINDOW_OUTPUT = 4;  // last beat at the output
localparam int WINDOW_HOST_FIRST = 8;  // host tready rise to its discarded first frame's count
localparam int WINDOW_NONE = -1;  // no bound from the model, only the order of reads is checked

typedef struct {
  int        index;
  longint    accepted;
  bit [31:0] value;
  int        epoch;
} watch_read_t;

bit watch_on;
longint watch_base[WATCH_WORDS];
longint watch_shadow[WATCH_WORDS];
longint watch_cycle[WATCH_WORDS][$];
longint watch_total[WATCH_WORDS][$];
bit [31:0] watch_previous[WATCH_WORDS];
bit watch_previous_valid[WATCH_WORDS];
watch_read_t watch_reads[$];
longint last_read_accept;

// Stimulus measures and read results
int watch_checked;
int watch_open;  // reads whose two bounds differed
int watch_untimed;
int watch_failures;
int watch_widest;  // most words changed by one handshake cycle
int watch_run;  // most consecutive cycles in which one word changed
int watch_run_index;
longint watch_last_change[WATCH_WORDS];
int watch_run_length[WATCH_WORDS];

initial begin
  watch_on = 0;
  watch_checked = 0;
  watch_open = 0;
  watch_untimed = 0;
  watch_failures = 0;
  watch_widest = 0;
  watch_run = 0;
  watch_run_index = -1;
  last_read_accept = -1;
end

function automatic longint model_word(int index);
  int rule;
  if (index < `CRS_EV_N) return longint'(u_model.count[index]);
  rule = (index - `CRS_EV_N) / 3;
  case ((index - `CRS_EV_N) % 3)
    0: return longint'(u_model.rule_frames[rule]);
    1: return longint'(u_model.rule_bytes[rule]);
    default: return longint'(u_model.rule_policed[rule]);
  endcase
endfunction

function automatic bit [11:0] watch_address(int index);
  int rule;
  if (index < `CRS_EV_N) return 12'(`CRS_REG_COUNTER + 4 * index);
  rule = (index - `CRS_EV_N) / 3;
  return 12'(`CRS_REG_RULE_COUNTERS + 16 * rule + 4 * ((index - `CRS_EV_N) % 3));
endfunction

function automatic string watch_name(int index);
  string kinds[3];
  kinds = '{"RULE_FRAMES", "RULE_BYTES", "RULE_POLICED"};
  if (index < `CRS_EV_N) return counter_names[index];
  return $sformatf("%s[%0d]", kinds[(index-`CRS_EV_N)%3], (index - `CRS_EV_N) / 3);
endfunction

// The handshake each counter belongs to. Queue drops belong to byte 23, which the model does not
// know until admission is settled, and DROP_HELD_ERR and SUP_TX have rules of their own, so the
// watch only checks their order. A refused supervision node shares NODE_REFUSED with data frames
// and takes the longer bound.
function automatic int watch_window(int index);
  int field;
  if (index >= `CRS_EV_N) return (index - `CRS_EV_N) % 3 == 1 ? WINDOW_END : WINDOW_HEADER;
  if (index >= `CRS_EV_GLOBAL_BASE) begin
    field = index - `CRS_EV_GLOBAL_BASE;
    if (field == `CRS_EV_TWIN_LOSS || field == `CRS_EV_STASH_OVF) return WINDOW_END;
    if (field == `CRS_EV_NODE_REFUSED || field == `CRS_EV_SUP_RX) return WINDOW_SUP;
    if (field == `CRS_EV_SUP_TX) return WINDOW_NONE;
    return WINDOW_HEADER;
  end
  if (index >= `CRS_EV_OUT_BASE(0)) begin
    field = index % 8;
    if (field == `CRS_EV_TX_FRAMES || field == `CRS_EV_TX_ERR) return WINDOW_OUTPUT;
    return field >= 6 ? WINDOW_HEADER : WINDOW_NONE;
  end
  field = index % 16;
  if (field >= `CRS_EV_RX_BAD_FCS && field <= `CRS_EV_RX_TRUNC) return WINDOW_END;
  return WINDOW_HEADER;
endfunction

// OUTPUT LOG
// Every frame end at an output, with its epoch and running totals of frames and frames with
// tuser, for TX_FRAMES and TX_ERR. The reset marker is no frame.
int out_epoch;
bit out_in_reset;
bit out_marker_wanted[4];
longint out_end_cycle[4][$];
int out_end_epoch[4][$];
int out_end_frames[4][$];
int out_end_errors[4][$];

initial begin
  out_epoch = 0;
  out_in_reset = 0;
  foreach (out_marker_wanted[p]) out_marker_wanted[p] = 1;
end

always @(posedge clk) begin
  if (!rst_n) begin
    if (!out_in_reset) out_epoch++;
    out_in_reset = 1;
    foreach (out_marker_wanted[p]) out_marker_wanted[p] = 1;
  end else begin
    out_in_reset = 0;
    for (int p = 0; p < 4; p++) begin
      if (!(out_tvalid[p] && out_tready[p] && out_tlast[p])) continue;
      if (out_marker_wanted[p]) begin
        if (out_tuser[p]) out_marker_wanted[p] = 0;
        continue;
      end
      if (out_end_cycle[p].size() != 0 && out_end_epoch[p][$] == out_epoch) begin
        out_end_frames[p].push_back(out_end_frames[p][$] + 1);
        out_end_errors[p].push_back(out_end_errors[p][$] + out_tuser[p]);
      end else begin
        out_end_frames[p].push_back(1);
        out_end_errors[p].push_back(out_tuser[p]);
      end
      out_end_cycle[p].push_back(cycle);
      out_end_epoch[p].push_back(out_epoch);
    end
  end
end

// Frames, or frames with tuser, that ended at an output in one epoch up to cycle limit
function automatic longint out_total_at(int port, bit errors, int epoch, longint limit);
  int low;
  int high;
  int middle;
  int found;
  low   = 0;
  high  = out_end_cycle[port].size() - 1;
  found = -1;
  while (low <= high) begin
    middle = (low + high) / 2;
    if (out_end_cycle[port][middle] <= limit) begin
      found = middle;
      low   = middle + 1;
    end else high = middle - 1;
  end
  if (found < 0 || out_end_epoch[port][found] != epoch) return 0;
  return errors ? out_end_errors[port][found] : out_end_frames[port][found];
endfunction

// Model count after every change logged up to cycle limit
function automatic longint watch_total_at(int index, longint limit);
  int low;
  int high;
  int middle;
  int found;
  low   = 0;
  high  = watch_cycle[index].size() - 1;
  found = -1;
  while (low <= high) begin
    middle = (low + high) / 2;
    if (watch_cycle[index][middle] <= limit) begin
      found = middle;
      low   = middle + 1;
    end else high = middle - 1;
  end
  return found < 0 ? watch_base[index] : watch_total[index][found];
endfunction

function automatic void watch_fail(string text);
  watch_failures++;
  if (watch_failures <= 20) fail(text);
  else if (watch_failures == 21) fail("more counter read failures follow, not shown");
  else failures++;
endfunction

function automatic void watch_evaluate(watch_read_t read);
  int window;
  longint low;
  longint high;
  longint rise;
  int index;
  index = read.index;
  if (watch_previous_valid[index] && read.value < watch_previous[index])
    watch_fail($sformatf(
               "%s read %0d at cycle %0d, below its earlier read of %0d",
               watch_name(
                   index
               ),
               read.value,
               read.accepted,
               watch_previous[index]
               ));
  watch_previous[index] = read.value;
  watch_previous_valid[index] = 1;
  window = watch_window(index);
  if (window == WINDOW_NONE) begin
    watch_untimed++;
    return;
  end
  if (index >= `CRS_EV_OUT_BASE(0) && index < `CRS_EV_GLOBAL_BASE && window == WINDOW_OUTPUT) begin
    low = out_total_at(
        (index -
        `CRS_EV_OUT_BASE(0)
        ) / 8,
        index % 8 == `CRS_EV_TX_ERR,
        read.epoch,
        read.accepted - window
    );
    high = out_total_at((index - `CRS_EV_OUT_BASE(0)) / 8, index % 8 == `CRS_EV_TX_ERR, read.epoch,
                        read.accepted);
  end else begin
    low  = watch_total_at(index, read.accepted - window);
    high = watch_total_at(index, read.accepted);
  end

  // The host counts its discarded first frame when tready rises, before that frame ends, and
  // ahead of any other truncation since reset
  if (index == 16 * PORT_HOST + `CRS_EV_RX_TRUNC && ready_rise[PORT_HOST] >= 0) begin
    rise = reset_release + 1 + ready_rise[PORT_HOST];
    if (read.accepted + 1 >= rise && high < 1) high = 1;
    if (read.accepted >= rise + WINDOW_HOST_FIRST && low < 1) low = 1;
  end

  watch_checked++;
  if (high != low) watch_open++;
  if (longint'(read.value) < low || longint'(read.value) > high)
    watch_fail($sformatf(
               "%s read %0d, accepted at cycle %0d, model between %0d and %0d",
               watch_name(
                   index
               ),
               read.value,
               read.accepted,
               low,
               high
               ));
endfunction

always @(posedge clk) if (rst_n && axil_arvalid && axil_arready) last_read_accept = cycle;

// The model is called in the posedge monitor with the cycle before the increment, so a change
// seen at the next falling edge belongs to cycle - 1.
always @(negedge clk) begin
  longint value;
  int changed;
  if (watch_on) begin
    if (!rst_n) begin
      while (watch_reads.size() != 0) watch_evaluate(watch_reads.pop_front());
      for (int i = 0; i < WATCH_WORDS; i++) begin
        watch_cycle[i].delete();
        watch_total[i].delete();
        watch_previous_valid[i] = 0;
        watch_base[i] = model_word(i);
        watch_shadow[i] = watch_base[i];
      end
    end else begin
      changed = 0;
      for (int i = 0; i < WATCH_WORDS; i++) begin
        value = model_word(i);
        if (value == watch_shadow[i]) continue;
        watch_cycle[i].push_back(cycle - 1);
        watch_total[i].push_back(value);
        watch_shadow[i] = value;
        changed++;
        if (watch_last_change[i] == cycle - 2) watch_run_length[i]++;
        else watch_run_length[i] = 1;
        watch_last_change[i] = cycle - 1;
        if (watch_run_length[i] > watch_run) begin
          watch_run = watch_run_length[i];
          watch_run_index = i;
        end
      end
      if (changed > watch_widest) watch_widest = changed;
      while (watch_reads.size() != 0 && watch_reads[0].accepted + 8 < cycle)
      watch_evaluate(watch_reads.pop_front());
    end
  end
end

task automatic watch_start();
  for (int i = 0; i < WATCH_WORDS; i++) begin
    watch_cycle[i].delete();
    watch_total[i].delete();
    watch_previous_valid[i] = 0;
    watch_base[i] = model_word(i);
    watch_shadow[i] = watch_base[i];
    watch_last_change[i] = -10;
    watch_run_length[i] = 0;
  end
  watch_reads.delete();
  watch_on = 1;
endtask

task automatic watch_read(int index);
  watch_read_t read;
  bit [31:0] value;
  reg_read(watch_address(index), value);
  read.index = index;
  read.accepted = last_read_accept;
  read.value = value;
  read.epoch = out_epoch;
  watch_reads.push_back(read);
endtask

// Waits until every read taken so far has been checked
task automatic watch_settle();
  wait_cycles(12);
  if (watch_reads.size() != 0) fail("counter reads left unchecked");
endtask

// A third of the reads go to the counters that the storm drives hardest
function automatic int watch_pick();
  int roll;
  roll = $urandom_range(99);
  if (roll < 40) return $urandom_range(`CRS_EV_N - 1);
  if (roll < 67) return `CRS_EV_N + $urandom_range(3 * `CRS_RULES - 1);
  case ($urandom_range(
      5
  ))
    0: return 16 * $urandom_range(3) + `CRS_EV_RX_RUNT;
    1: return 16 * $urandom_range(3) + `CRS_EV_RX_FRAMES;
    2: return 16 * $urandom_range(3) + `CRS_EV_RX_BAD_FCS;
    3: return `CRS_EV_N + 3 * 31 + $urandom_range(1);
    4: return `CRS_EV_N + 3 * 1 + 2;
    default: return `CRS_EV_GLOBAL_BASE + `CRS_EV_NO_TARGET;
  endcase
endfunction

// COUNTER STORM
// All four inputs run back to back at one byte a cycle with runts, bad-FCS, size-error and
// truncated frames mixed into frames that hit rules and policers. The outputs are always ready and
// get at most about two thirds of the bytes, so no queue fills and the model can call every
// duplicate.
localparam bit [47:0] STORM_PASS = 48'h0A_00_00_00_00_1E;  // rule 0, policer always passes
localparam bit [47:0] STORM_POLICED = 48'h0A_00_00_00_00_1F;  // rule 1, policer never written
localparam bit [47:0] STORM_LONG = 48'h0A_00_00_00_00_23;  // truncated frames, default action
localparam bit [15:0] TYPE_NO_TARGET = 16'h88CC;
localparam bit [15:0] TYPE_DROPPED = 16'h88B8;
localparam bit [15:0] TYPE_DEFAULT = 16'h9000;

bytes_t storm_last_forwarded[2];

function automatic bit [47:0] storm_source(int port);
  return port == PORT_A ? 48'h0A_00_00_00_00_22 : 48'h0A_00_00_00_00_29;
endfunction

function automatic void storm_runts(int port);
  bytes_t runt;
  int count;
  count = $urandom_range(9) == 0 ? 20 + $urandom_range(200) : 1;
  for (int k = 0; k < count; k++) begin
    runt.delete();
    repeat (count > 1 ? 1 : 1 + $urandom_range(22)) runt.push_back(8'($urandom));
    send(port, runt, $urandom_range(3) == 0);
  end
endfunction

// Frames that leave good on a ring output keep their length, so they are 60 bytes or more
function automatic void storm_ring(int port, int roll);
  bit [47:0] da;
  bit [47:0] sa;
  bytes_t frame;
  int length;
  int full;
  bit bad;
  da = port == PORT_A ? node_mac(1) : node_mac(2);
  sa = storm_source(port);
  length = 24 + $urandom_range(96);
  full = 60 + $urandom_range(60);
  bad = 0;
  if (roll < 50) begin
    // Forwarded through rule 0 or the catch-all rule
    if (port == PORT_A && $urandom_range(1) == 0) sa = STORM_PASS;
    bad   = $urandom_range(3) == 0;
    frame = ring_frame(port, da, sa, take_seq(sa), bad ? length : full);
    if (!bad) storm_last_forwarded[port] = frame;
  end else if (roll < 70) begin
    frame = ring_frame(port, da, STORM_POLICED, take_seq(STORM_POLICED), length);
  end else if (roll < 78) begin
    frame = ring_frame(port, da, sa, take_seq(sa), length, TYPE_NO_TARGET);
  end else if (roll < 83) begin
    frame = make_frame(da, sa, length, 16'h0800, 1, take_seq(sa), port == PORT_B, NET_ID, 0,
                       16'h6005, 2);
  end else if (roll < 86) begin
    frame = make_frame(da, sa, length);
  end else if (roll < 89) begin
    frame = make_frame(da, sa, full, 16'h0800, 1, take_seq(sa), port == PORT_B, 3'd2);
  end else if (roll < 92) begin
    frame = ring_frame(port, da, OWN_MAC, take_seq(OWN_MAC), length);
  end else if (roll < 96) begin
    if (storm_last_forwarded[port].size() != 0) frame = storm_last_forwarded[port];
    else frame = ring_frame(port, da, sa, take_seq(sa), full);
  end else if (roll < 98) begin
    frame = ring_frame(port, da, sa, take_seq(sa) - 16'd1000, length);
  end else begin
    frame = ring_frame(port, da, STORM_LONG, take_seq(STORM_LONG), 1537 + $urandom_range(3),
                       TYPE_DEFAULT);
  end
  send(port, frame, bad);
endfunction

function automatic void storm_inter(int roll);
  bytes_t frame;
  int length;
  length = 24 + $urandom_range(96);
  if (roll < 55) frame = make_frame(OWN_MAC, proxy_mac(1), length);
  else if (roll < 70) frame = make_frame(proxy_mac(2), proxy_mac(1), length);
  else if (roll < 85) frame = make_frame(OWN_MAC, proxy_mac(1), length, TYPE_DROPPED);
  else if (roll < 98) frame = make_frame(OWN_MAC, proxy_mac(1), length, TYPE_NO_TARGET);
  else frame = make_frame(OWN_MAC, proxy_mac(1), 1537 + $urandom_range(3), TYPE_DEFAULT);
  send(PORT_INTER, frame, roll < 55 && $urandom_range(3) == 0);
endfunction

function automatic void storm_host(int roll);
  bytes_t frame;
  int length;
  length = 24 + $urandom_range(96);
  if (roll < 60) frame = make_frame(proxy_mac(1), OWN_MAC, length);
  else if (roll < 75) frame = make_frame(proxy_mac(1), FOREIGN, length);
  else if (roll < 90) frame = make_frame(proxy_mac(1), OWN_MAC, length, TYPE_NO_TARGET);
  else if (roll < 98) frame = make_frame(proxy_mac(1), OWN_MAC, length, TYPE_DEFAULT);
  else frame = make_frame(proxy_mac(1), OWN_MAC, 1537, TYPE_DEFAULT);
  send(PORT_HOST, frame, roll < 60 && $urandom_range(4) == 0);
endfunction

function automatic void storm_traffic(int items);
  for (int p = 0; p < 4; p++) begin
    for (int k = 0; k < items; k++) begin
      if ($urandom_range(99) < 40) begin
        storm_runts(p);
        continue;
      end
      case (p)
        PORT_A, PORT_B: storm_ring(p, $urandom_range(99));
        PORT_INTER: storm_inter($urandom_range(99));
        default: storm_host($urandom_range(99));
      endcase
    end
  end
endfunction

task automatic storm_rules();
  bit [127:0] value;
  bit [127:0] mask;
  value = 0;
  mask  = 0;
  match_sa(value, mask, STORM_PASS);
  install_rule(0, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(0, 1000000, 1000, 400000);
  value = 0;
  mask  = 0;
  match_sa(value, mask, STORM_POLICED);
  install_rule(1, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_INTER);
  match_etype(value, mask, TYPE_DROPPED);
  install_rule(2, value, mask, action_of(4'hF, 0, 0, 0, 1));
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_HOST);
  match_etype(value, mask, 16'h0800);
  install_rule(3, value, mask, action_of(4'b0100));
  value = 0;
  mask  = 0;
  match_etype(value, mask, TYPE_NO_TARGET);
  install_rule(4, value, mask, action_of(4'b0000));
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h0800);
  install_rule(31, value, mask, action_of(4'hF));
endtask

// Reads counters until every source is empty
task automatic storm_reads();
  do watch_read(watch_pick()); while (!sources_idle());
endtask

task automatic test_counters_storm();
  int items;
  classifier_checks = 1;
  learn_tables(2, 2);
  storm_rules();
  for (int p = 0; p < 4; p++) begin
    set_pace(p, PACE_FULL, 0);
    set_ready(p, READY_ALWAYS);
  end
  items = 700 + $urandom_range(200);
  watch_start();

  // Every output in use
  storm_traffic(items);
  storm_reads();
  drain();

  // The interlink and the proxies switched off
  set_mode(1, 0);
  storm_traffic(items / 3);
  storm_reads();
  drain();
  set_mode(1, 1);

  // One last read of every word, which finish_test then compares with the model
  for (int i = 0; i < WATCH_WORDS; i++) watch_read(i);
  watch_settle();
  storm_report();
endtask

task automatic storm_report();
  int weakest[4];
  $display("counter watch: %0d bounded reads, %0d with an open band, %0d untimed reads",
           watch_checked, watch_open, watch_untimed);
  $display("counter watch: up to %0d words changed in one cycle, %s changed in %0d cycles running",
           watch_widest, watch_run_index >= 0 ? watch_name(watch_run_index) : "none", watch_run);
  for (int p = 0; p < 4; p++) begin
    $display("input %0d: %0d frames, %0d runts, %0d bad FCS, %0d truncated", p,
             u_model.count[16*p+`CRS_EV_RX_FRAMES], u_model.count[16*p+`CRS_EV_RX_RUNT],
             u_model.count[16*p+`CRS_EV_RX_BAD_FCS], u_model.count[16*p+`CRS_EV_RX_TRUNC]);
    if (u_model.count[16*p+`CRS_EV_RX_RUNT] < 200 || u_model.count[16*p+`CRS_EV_RX_FRAMES] < 200 ||
        u_model.count[16*p+`CRS_EV_RX_TRUNC] == 0 || u_model.count[16*p+`CRS_EV_CLS_DROP] +
        u_model.count[16*p+`CRS_EV_MODE_DROP] + u_model.count[16*p+`CRS_EV_SA_DROP] == 0)
      fail($sformatf("input %0d saw too few events of some kind", p));
  end
  if (u_model.count[`CRS_EV_RX_BAD_FCS] == 0 || u_model.count[`CRS_EV_RX_SIZE_ERR] == 0 ||
      u_model.count[`CRS_EV_DUP_FWD] == 0 || u_model.count[`CRS_EV_RX_OWN] == 0 ||
      u_model.count[`CRS_EV_GLOBAL_BASE+`CRS_EV_BEHIND] == 0 ||
      u_model.count[`CRS_EV_GLOBAL_BASE+`CRS_EV_NO_TARGET] == 0 ||
      u_model.count[16*PORT_INTER+`CRS_EV_LOCAL_DROP] == 0 ||
      u_model.count[16*PORT_INTER+`CRS_EV_MODE_DROP] == 0)
    fail("the storm missed an error or drop kind");
  if (u_model.rule_policed[1] == 0 || u_model.rule_bytes[0] == 0 || u_model.rule_frames[2] == 0 ||
      u_model.rule_bytes[3] == 0 || u_model.rule_bytes[31] == 0)
    fail("the storm missed a rule counter");
  if (watch_widest < 6) fail("no cycle changed six counter words at once");
  if (watch_run < 40) fail("no counter word changed in 40 cycles running");
  if (watch_open < 100) fail("fewer than 100 reads met a counter in motion");
endtask

// READS ACROSS RESET
// Counters are busy when reset comes. From the first cycle after it, through the init walk and
// past the discarded first frames, every word is read over and over.
task automatic test_counters_reset();
  int order[$];
  longint accepts[$];
  int walk_reads;
  longint end_at;
  longint rise;
  classifier_checks = 1;
  learn_tables(2, 2);
  storm_rules();
  for (int p = 0; p < 4; p++) begin
    set_pace(p, PACE_FULL, 0);
    set_ready(p, READY_ALWAYS);
  end
  storm_traffic(60);
  for (int p = 0; p < 4; p++)
    send(p, p < 2 ? ring_frame(p, MCAST, storm_source(p), take_seq(storm_source(p)), 1400
         ) : make_frame(MCAST, p == PORT_INTER ? proxy_mac(1) : OWN_MAC, 1400));
  watch_start();
  wait_cycles(1500 + $urandom_range(1000));
  for (int k = 0; k < 40; k++) watch_read(watch_pick());
  if (u_model.count[`CRS_EV_RX_FRAMES] == 0 || u_model.rule_frames[31] == 0)
    fail("no counter was busy before reset");
  for (int p = 0; p < 4; p++)
    if (source_pending(p) == 0) fail($sformatf("input %0d was idle when reset came", p));

  // Reads from the first cycle after reset
  apply_reset(4 + $urandom_range(12));
  for (int p = 0; p < 4; p++) set_pace(p, PACE_LINE);
  for (int i = 0; i < WATCH_WORDS; i++) order.push_back(i);
  order.shuffle();
  end_at = reset_release + 700;
  while (cycle < end_at) begin
    foreach (order[i]) begin
      watch_read(order[i]);
      accepts.push_back(last_read_accept);
      if (cycle >= end_at) break;
    end
  end
  watch_settle();
  if (accepts[0] != reset_release + 1)
    fail($sformatf("first read after reset accepted %0d cycles after it", accepts[0] - reset_release
         ));

  // Reads accepted before any tready rose fell inside the init walk
  rise = -1;
  foreach (ready_rise[p]) begin
    if (ready_rise[p] < 0) fail($sformatf("input %0d tready never rose", p));
    else if (rise < 0 || reset_release + 1 + ready_rise[p] < rise)
      rise = reset_release + 1 + ready_rise[p];
  end
  walk_reads = 0;
  foreach (accepts[k]) if (accepts[k] < rise) walk_reads++;
  $display("counter reads after reset: %0d, %0d of them in the init walk", accepts.size(),
           walk_reads);
  if (walk_reads < 50) fail("fewer than 50 counter reads fell in the init walk");

  configure();
  learn_tables(2, 2);
  $display("counter watch: %0d bounded reads, %0d with an open band", watch_checked, watch_open);
  if (u_model.count[16*PORT_HOST+`CRS_EV_RX_TRUNC] != 1)
    fail("the host did not discard a first frame after reset");
endtask

task automatic run_counter_test(string name, output bit found);
  found = 1;
  case (name)
    "counters_storm": test_counters_storm();
    "counters_reset": test_counters_reset();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
