// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// COMMON TIMING
// Supervision rounds and node and proxy aging are pushed far out, so that only the history
// forget time acts within a test. TICK 0 ticks every cycle like 1.
localparam int CORNER_LONG = 60000;

task automatic corner_timing(int tick, int hist_forget, int long_forget = CORNER_LONG);
  reg_write(`CRS_REG_SUP_INTERVAL, 32'd65535);
  reg_write(`CRS_REG_PROXY_FORGET, 32'(long_forget));
  reg_write(`CRS_REG_NODE_FORGET, 32'(long_forget));
  reg_write(`CRS_REG_HIST_FORGET, 32'(hist_forget));
  reg_write(`CRS_REG_TICK, 32'(tick));
  u_model.tick_cycles = tick < 2 ? 1 : tick;
  u_model.hist_forget = hist_forget;
  u_model.node_forget = long_forget;
endtask

task automatic read_register_expect(bit [11:0] address, bit [31:0] expected, string name);
  bit [31:0] value;
  reg_read(address, value);
  if (value != expected) fail($sformatf("%s reads 0x%0h, 0x%0h expected", name, value, expected));
endtask

// HISTORY STASH OVERFLOW
// Thirteen sources share their four candidate rows. The first twelve fill the ways and the
// stash, and the thirteenth overwrites the oldest, which is new again afterwards. Members send
// one at a time, several ticks apart, so that their ages all differ. The same MACs collide in
// the node table, where the thirteenth is refused.
localparam bit [47:0] STASH_BASE = 48'h06_31_42_53_64_75;
localparam int STASH_SET = 13;
localparam int STASH_SPACING = 600;  // cycles, over nine ticks of TABLE_TICK

bit [47:0] stash_crowd[$];
bytes_t stash_frames[$];

task automatic stash_send(int k);
  send(k % 2, stash_frames[k]);
  wait_source_idle(k % 2);
  wait_cycles(STASH_SPACING);
endtask

// Forward, interlink and host bitmaps of the model's entry, and its age when asked
function automatic void stash_check_entry(bit [47:0] mac, window_t words, longint read_cycle,
                                          bit check_age);
  bit [63:0] maps[3];
  longint expected_age;
  for (int d = 0; d < 3; d++) maps[d] = {words[5+2*d], words[4+2*d]};
  if (words[3][15:0] != u_model.history[mac].base)
    fail($sformatf("history entry %012h has window base %0d, model %0d", mac, words[3][15:0],
                   u_model.history[mac].base));
  for (int d = 0; d < 3; d++)
    if (maps[d] != u_model.history[mac].map[d])
      fail($sformatf("history entry %012h bitmap %0d is 0x%016h, model 0x%016h", mac, d, maps[d],
                     u_model.history[mac].map[d]));
  if (!check_age) return;

  // The update lags the byte the model saw by up to a tick, and the slot is taken between the
  // TBL_CMD write and the end of busy
  expected_age = (read_cycle - u_model.history_stamp[mac]) / TABLE_TICK;
  if (longint'(words[3][31:16]) + 2 < expected_age || longint'(words[3][31:16]) > expected_age + 1)
    fail($sformatf("history entry %012h has age %0d, about %0d expected", mac, words[3][31:16],
                   expected_age));
endfunction

// Every member the model holds is found among the candidates and the stash, and no slot of the
// set holds anything else
task automatic stash_read_set(bit check_age);
  window_t words;
  window_t found[bit [47:0]];
  longint found_at[bit [47:0]];
  longint read_cycle;
  bit [47:0] mac;
  bit live[bit [47:0]];
  int slot;
  foreach (stash_crowd[k]) if (u_model.history.exists(stash_crowd[k])) live[stash_crowd[k]] = 1;
  for (int pass = 0; pass < 4 && found.size() < live.size(); pass++) begin
    for (int s = 0; s < 12; s++) begin
      if (s < 4)
        slot = (s << `CRS_HIST_ROW_W) + crs_table_hash_pkg::table_row(
            stash_crowd[0], s, `CRS_HIST_ROW_W);
      else slot = (4 << `CRS_HIST_ROW_W) + s - 4;
      read_cycle = cycle;
      table_window_read(`CRS_TBL_HISTORY, slot, words);
      if (!words[0][0]) continue;
      mac = window_mac(words);
      if (!live.exists(mac))
        fail($sformatf("history slot %0d holds %012h, which the model does not hold", slot, mac));
      else begin
        found[mac] = words;
        found_at[mac] = read_cycle;
      end
    end
  end
  foreach (live[m])
    if (!found.exists(m)) fail($sformatf("history entry %012h not found in its set", m));
    else stash_check_entry(m, found[m], found_at[m], check_age);
  $display("history set: %0d of %0d members held", found.size(), stash_crowd.size());
endtask

task automatic test_hist_stash_overflow();
  bit [47:0] da;
  colliding(STASH_BASE, STASH_SET, stash_crowd);
  table_timing();
  for (int k = 0; k < STASH_SET; k++) begin
    case (k % 3)
      0: da = MCAST;
      1: da = UNKNOWN_1;
      default: da = OWN_MAC;
    endcase
    stash_frames.push_back(ring_frame(k % 2, da, stash_crowd[k], 16'(1000 * k + 37), 60 + 4 * k));
  end

  // Ways, then stash
  for (int k = 0; k < STASH_SET - 1; k++) stash_send(k);
  expect_count(96 + `CRS_EV_STASH_OVF, 0);
  read_register_expect(`CRS_REG_HIST_STASH, 32'h0808, "HIST_STASH with a full stash");
  stash_read_set(1);

  // One more overwrites the oldest
  stash_send(STASH_SET - 1);
  expect_count(96 + `CRS_EV_STASH_OVF, 1);
  if (u_model.history.exists(stash_crowd[0])) fail("the model kept the oldest member");
  read_register_expect(`CRS_REG_HIST_STASH, 32'h0808, "HIST_STASH after an overwrite");
  stash_read_set(1);

  // Every member still held is a duplicate. The repeats need not refresh an age, but they
  // come in the order of the first frames, so the oldest member stays the oldest.
  for (int k = 1; k < STASH_SET; k++) stash_send(k);
  expect_count(96 + `CRS_EV_STASH_OVF, 1);

  // The overwritten member is new again and overwrites the next oldest, and so on
  for (int k = 0; k < 3; k++) begin
    stash_send(k);
    expect_count(96 + `CRS_EV_STASH_OVF, 2 + k);
  end
  if (u_model.history_overwrites != 4)
    fail($sformatf("the model counts %0d overwrites, 4 expected", u_model.history_overwrites));
  stash_read_set(0);
  drain();
endtask

// SHORT FORGET TIMES
// For each tick period and history forget time, fresh sources send a frame and then the same
// sequence again. An entry is forgotten once HIST_FORGET ticks have passed since its last
// update, and ticks come at a phase the testbench does not know. The update lags the byte that
// the model sees by up to AGE_SLACK cycles, and so does the lookup, so a repeat is placed where
// the outcome is certain: at least forget * tick + AGE_SLACK cycles after the update, or at most
// (forget - 1) * tick - AGE_SLACK cycles. The model flags any lookup between the two.
localparam longint AGE_SLACK = 64;
localparam longint AGE_GUARD = 30;  // pacing and start jitter of a frame
localparam int BYTE23_CYCLES = 62;  // byte 0 to byte 23 at line rate

int age_probes_new;
int age_probes_duplicate;
int age_source;

function automatic bit [47:0] age_mac();
  age_source++;
  return node_mac(300 + age_source);
endfunction

function automatic bit age_certain(longint age, int tick, int forget);
  longint period;
  period = tick < 2 ? 1 : tick;
  return age + AGE_SLACK + AGE_GUARD <= longint'(forget - 1) * period ||
      age >= longint'(forget) * period + AGE_SLACK + AGE_GUARD;
endfunction

function automatic bit age_forgotten(longint age, int tick, int forget);
  longint period;
  period = tick < 2 ? 1 : tick;
  return age >= longint'(forget) * period + AGE_SLACK + AGE_GUARD;
endfunction

// Starts a frame so that its byte 23 comes this many cycles after now
task automatic send_byte23_at(int port, bytes_t frame, longint delay);
  send(port, frame, 0, cycle + delay - BYTE23_CYCLES);
endtask

task automatic age_count(bit forgotten);
  if (forgotten) age_probes_new++;
  else age_probes_duplicate++;
endtask

// The twin starts while the first copy is still arriving, so the first copy's pending record
// makes it a duplicate. The twin is long enough for its own end to come at a certain age.
task automatic age_overlap(int tick, int forget);
  bit [47:0] source;
  bytes_t first;
  bytes_t twin;
  int lengths[5];
  int length;
  longint age;
  lengths = '{100, 200, 400, 800, 1400};
  length = -1;
  foreach (lengths[i]) begin
    age = 40 + (8 * longint'(lengths[i])) / 3 - 160;
    if (length < 0 && age_certain(age, tick, forget)) length = lengths[i];
  end
  if (length < 0) begin
    fail($sformatf("no twin length gives a certain age at tick %0d, forget %0d", tick, forget));
    return;
  end
  source = age_mac();
  first = ring_frame(PORT_A, MCAST, source, 16'd700);
  twin = ring_frame(PORT_B, MCAST, source, 16'd700, length);
  send(PORT_A, first, 0, cycle + 10);
  send(PORT_B, twin, 0, cycle + 50);
  wait_source_idle(PORT_B);
  age_probes_duplicate++;
  wait_cycles(100);
endtask

// The same frame again after the entry is surely forgotten, or surely not
task automatic age_repeat(int tick, int forget, bit late);
  bit [47:0] source;
  bytes_t frame;
  longint period;
  longint delay;
  period = tick < 2 ? 1 : tick;
  if (late) delay = longint'(forget) * period + AGE_SLACK + AGE_GUARD + 10;
  else delay = longint'(forget - 1) * period - AGE_SLACK - AGE_GUARD - 10;
  if (!age_certain(delay, tick, forget) || delay < 20) return;
  source = age_mac();
  frame = ring_frame(PORT_A, MCAST, source, 16'd900);
  send(PORT_A, frame);
  wait_source_idle(PORT_A);
  send_byte23_at(late ? PORT_A : PORT_B, late ? frame : twin_of(frame), delay);
  wait_source_idle(late ? PORT_A : PORT_B);
  age_count(late);
  wait_cycles(100);
endtask

// A header that sets a bit refreshes the age, so the first sequence is still a duplicate when
// its own entry would have been forgotten without the refresh
task automatic age_refresh(int tick, int forget);
  bit [47:0] source;
  bytes_t frame;
  longint step;
  if (forget < 3) return;
  step = longint'(forget - 1) * tick - AGE_SLACK - AGE_GUARD - 10;
  if (2 * step < longint'(forget) * tick + AGE_SLACK + AGE_GUARD) return;
  source = age_mac();
  frame  = ring_frame(PORT_A, MCAST, source, 16'd1200);
  send(PORT_A, frame);
  wait_source_idle(PORT_A);
  send_byte23_at(PORT_B, ring_frame(PORT_B, MCAST, source, 16'd1195), step);
  wait_cycles(int'(step));
  send_byte23_at(PORT_A, frame, step);
  wait_source_idle(PORT_A);
  age_probes_duplicate++;
  wait_cycles(100);
endtask

task automatic test_hist_forget_short();
  int ticks[9];
  int forgets[9];
  ticks = '{1, 1, 0, 2, 2, 16, 100, 200, 400};
  forgets = '{1, 2, 1, 1, 2, 2, 1, 2, 3};
  u_model.age_margin = AGE_SLACK;
  age_probes_new = 0;
  age_probes_duplicate = 0;
  age_source = 0;
  foreach (ticks[c]) begin
    $display("forget %0d ticks of %0d cycles", forgets[c], ticks[c]);
    corner_timing(ticks[c], forgets[c]);
    wait_cycles(500);
    age_overlap(ticks[c], forgets[c]);
    age_repeat(ticks[c], forgets[c], 1);
    age_repeat(ticks[c], forgets[c], 0);
    age_refresh(ticks[c], forgets[c]);
    drain(400);
  end
  $display("age probes: %0d new again, %0d duplicates", age_probes_new, age_probes_duplicate);
  if (age_probes_new < 9 || age_probes_duplicate < 12) fail("too few age probes were certain");
endtask

// 16-BIT AGE WRAP
// A history source, a ring node and a proxy stay quiet for more than 65,536 ticks with forget
// times of 60,000. Their ages, taken modulo 65,536, then read as 100 ticks, but all three must
// be gone. A control source is refreshed every 20,000 ticks and is still a duplicate at the end.
localparam int WRAP_TICK = 8;
localparam int WRAP_FORGET = 60000;
localparam int WRAP_QUIET = 65536 + 100;  // ticks
localparam int WRAP_REFRESH = 20000;

task automatic test_hist_age_wrap();
  bit [47:0] quiet;
  bit [47:0] control;
  bit [47:0] proxy;
  bytes_t quiet_frame;
  bytes_t control_frame;
  window_t words;
  longint start;
  longint proxy_learned;
  bit proxy_forgotten;
  int refreshes;
  int slot;
  quiet = node_mac(340);
  control = node_mac(341);
  proxy = proxy_mac(40);
  max_cycles = cycle + longint'(WRAP_QUIET + 2000) * WRAP_TICK + 200000;
  corner_timing(WRAP_TICK, WRAP_FORGET, WRAP_FORGET);
  u_model.age_margin = AGE_SLACK;

  // Learn all three, then the control only stays fresh
  quiet_frame = ring_frame(PORT_A, MCAST, quiet, 16'd4000);
  control_frame = ring_frame(PORT_B, MCAST, control, 16'd9000);
  send(PORT_A, quiet_frame);
  send(PORT_B, control_frame);
  send(PORT_INTER, make_frame(OWN_MAC, proxy, 64));
  wait_source_idle(PORT_INTER);
  proxy_learned = cycle;
  drain(300);
  start = cycle;
  refreshes = 0;
  proxy_forgotten = 0;
  phase = "waiting out the quiet sources";
  while (cycle < start + longint'(WRAP_QUIET) * WRAP_TICK) begin
    if (cycle >= start + longint'(refreshes + 1) * WRAP_REFRESH * WRAP_TICK) begin
      refreshes++;
      control_frame = ring_frame(PORT_B, MCAST, control, 16'(9000 + refreshes));
      send(PORT_B, control_frame);
    end
    if (!proxy_forgotten &&
        cycle >= proxy_learned + longint'(WRAP_FORGET + 2) * WRAP_TICK + AGE_SLACK) begin
      u_model.forget_proxy(proxy);
      proxy_forgotten = 1;
    end
    wait_cycles(1000);
  end

  // The quiet source is gone from its candidates and the stash
  for (int s = 0; s < 12; s++) begin
    if (s < 4)
      slot = (s << `CRS_HIST_ROW_W) + crs_table_hash_pkg::table_row(quiet, s, `CRS_HIST_ROW_W);
    else slot = (4 << `CRS_HIST_ROW_W) + s - 4;
    table_window_read(`CRS_TBL_HISTORY, slot, words);
    if (words[0][0] && window_mac(words) == quiet)
      fail($sformatf("history slot %0d still holds %012h after %0d ticks", slot, quiet, WRAP_QUIET));
  end

  // The node is unknown, the quiet source new, the control a duplicate and the proxy no longer
  // ours. The host frame goes first, before the quiet source's frame learns it again.
  send(PORT_HOST, make_frame(quiet, OWN_MAC, 68));
  send(PORT_A, quiet_frame, 0, cycle + 600);
  send(PORT_B, control_frame, 0, cycle + 1000);
  send(PORT_A, ring_frame(PORT_A, MCAST, proxy, 16'd77, 70), 0, cycle + 1400);
  drain();
  if (refreshes < 3) fail($sformatf("the control source was refreshed %0d times", refreshes));
endtask

// OVERLAPPING POLICER CHECKS
// Four policed rules, one per payload EtherType, see frames from all four inputs at once. Each
// burst starts one frame on every input within 320 cycles, most of them of one type, so checks
// and debits of one policer from several inputs meet. A check that the model cannot call within
// the specification's windows is left open, and the frame's outputs decide it at the end. After
// each burst RULE_POLICED tells the model how many open frames were dropped, which narrows its
// levels again, and the policers are written again between segments.
localparam int POLICE_SEGMENTS = 12;
localparam int POLICE_BURSTS = 10;
localparam int POLICE_MAX_LENGTH = 160;
localparam int POLICE_SPREAD = 320;
localparam int POLICE_MIN_FRAME = 150;  // cycles from byte 0 to byte 59 at line rate, less a margin

task automatic police_overlap_rules(bit [15:0] types[4]);
  bit [127:0] value;
  bit [127:0] mask;
  bit [3:0] egress;
  for (int r = 0; r < 4; r++) begin
    value = 0;
    mask  = 0;
    match_etype(value, mask, types[r]);
    egress = $urandom_range(3) == 0 ? 4'(1 + $urandom_range(14)) : 4'hF;
    install_rule(r, value, mask, action_of(egress, $urandom_range(3) == 0, $urandom_range(4) == 0,
                                           $urandom_range(1), 0, 1));
  end
endtask

task automatic police_overlap_refill();
  int rho;
  int sigma;
  int peak;
  for (int r = 0; r < 4; r++) begin
    rho   = 1500 + $urandom_range(14000);
    sigma = 100 + $urandom_range(900);
    peak  = rho + 1 + $urandom_range(LINE_RATE);
    install_policer(r, sigma, rho, peak);
  end
endtask

// Once every frame has ended and its debit has landed
task automatic police_overlap_sync();
  bit [31:0] value;
  do @(posedge clk); while (!sources_idle());
  wait_cycles(120);
  for (int r = 0; r < 4; r++) begin
    if (u_model.pol_open_wire[r].size() == 0) continue;
    reg_read(12'(`CRS_REG_RULE_COUNTERS + 16 * r + 8), value);
    u_model.police_sync(r, value);
  end
endtask

function automatic bytes_t police_overlap_frame(int port, bit [15:0] etype);
  bit [47:0] das[4];
  bit [47:0] ring_sources[3];
  bit [47:0] da;
  bit [47:0] sa;
  int length;
  bit vlan;
  das = '{MCAST, BCAST, UNKNOWN_1, node_mac(1)};
  ring_sources = '{node_mac(57), node_mac(58), node_mac(59)};
  da = das[$urandom_range(3)];
  length = 60 + $urandom_range(POLICE_MAX_LENGTH - 60);
  vlan = $urandom_range(3) == 0;
  case (port)
    PORT_A, PORT_B: begin
      sa = ring_sources[$urandom_range(2)];
      return ring_frame(port, da, sa, take_seq(sa), length, etype, vlan);
    end
    PORT_INTER:
    return make_frame(da, proxy_mac(1 + $urandom_range(1)), length, etype, 0, 0, 0, NET_ID, vlan);
    default: return make_frame(da, OWN_MAC, length, etype, 0, 0, 0, NET_ID, vlan);
  endcase
endfunction

task automatic test_police_overlap();
  bit [15:0] types[4];
  bit [15:0] focus;
  bit [15:0] etype;
  longint start;
  int checks;
  int decided;
  express_room();
  learn_tables(2, 2);
  types = '{16'h0800, 16'h88B8, 16'h86DD, 16'h88CC};
  u_model.police_open_on = 1;
  u_model.police_frame_wire = POLICE_MAX_LENGTH + 4 + 24 + 6;
  u_model.police_min_frame_cycles = POLICE_MIN_FRAME;

  for (int segment = 0; segment < POLICE_SEGMENTS; segment++) begin
    if (segment % 4 == 0) police_overlap_rules(types);
    police_overlap_refill();
    for (int burst = 0; burst < POLICE_BURSTS; burst++) begin
      focus = types[$urandom_range(3)];
      start = cycle + 10;
      for (int port = 0; port < 4; port++) begin
        etype = $urandom_range(4) == 0 ? types[$urandom_range(3)] : focus;
        send(port, police_overlap_frame(port, etype), 0, start + $urandom_range(POLICE_SPREAD));
      end
      police_overlap_sync();
    end
  end
  drain();

  checks  = u_model.police_decided_pass + u_model.police_decided_drop + u_model.police_open_frames;
  decided = u_model.police_decided_pass + u_model.police_decided_drop;
  $display("policer checks: %0d, decided %0d passes and %0d drops, %0d left open", checks,
           u_model.police_decided_pass, u_model.police_decided_drop, u_model.police_open_frames);
  if (u_model.police_unresolved != 0)
    fail($sformatf("%0d open policer checks had no output either way", u_model.police_unresolved));
  if (u_model.police_sync_errors != 0)
    fail($sformatf("%0d RULE_POLICED reads disagree with the model", u_model.police_sync_errors));
  if (u_model.police_decided_pass < 40 || u_model.police_decided_drop < 20 || decided < checks / 2)
    fail("too few policer checks could be decided");
endtask

// PROXY WALK OVER MANY ROUNDS
// Over forty rounds run while churning proxies age out and are learned again at moments
// spread over the rounds, many of them while a walk runs. Some churners stay away for more
// than sixteen rounds before they come back. Two stable proxies and proxy_mac(1) are refreshed
// all along. The supervision checks require every proxy that did not change near a round in
// that round exactly once, and no proxy twice in any round.
localparam int WALK_ROUNDS = 44;
localparam int WALK_CHURNERS = 22;
localparam int WALK_LIVE = 4;  // churners live at once
localparam int WALK_INTERVAL = 64;  // ticks of 64 cycles, so that each round settles before the next

bit     [47:0] walk_idle       [$];
longint        walk_idle_since [bit [47:0]];
int            walk_left_round [bit [47:0]];  // rounds seen when a churner was retired

task automatic test_sup_walk_epoch();
  bit [47:0] members[$];
  bit [47:0] churners[$];
  bit [47:0] mac;
  bit churner[bit [47:0]];
  longint period;
  longint target;
  int first_round;
  int index;
  int picks[$];
  int away;
  int longest_away;
  int long_returns;
  colliding_macs(proxy_mac(80), WIDE_ROWS, 7, members);
  members.push_front(proxy_mac(80));
  foreach (members[i]) churners.push_back(members[i]);
  for (int i = 0; i < WALK_CHURNERS - 8; i++) churners.push_back(proxy_mac(100 + 7 * i));
  foreach (churners[i]) churner[churners[i]] = 1;
  max_cycles = cycle + 800000;
  learn_tables(1, 1);
  reg_write(`CRS_REG_PROXY_FORGET, 32'(RELEARN_FORGET));
  start_rounds(64, WALK_INTERVAL);
  period = WALK_INTERVAL * 64;

  relearn_join(proxy_mac(200), 62);
  relearn_join(proxy_mac(201), 63);
  for (int i = 0; i < WALK_LIVE; i++) relearn_join(churners[2 * i], 64);
  for (int i = 0; i < WALK_CHURNERS; i++)
    if (i % 2 == 1 || i >= 2 * WALK_LIVE) begin
      walk_idle.push_back(churners[i]);
      walk_idle_since[churners[i]] = 0;
    end
  relearn_refresh();
  relearn_until(cycle + 2 * period + 600);

  first_round = sup_rounds_seen;
  longest_away = 0;
  long_returns = 0;
  for (int k = 0; sup_rounds_seen < first_round + WALK_ROUNDS; k++) begin
    // Events land between 100 and 3,600 cycles into a round, across its walk and after it
    target = sup_round_times.size() != 0 ? sup_round_times[$] : cycle;
    while (target < cycle + 200) target += period;
    relearn_until(target + 100 + (k * 389) % 3500);

    // Retire a live churner, then bring back the one that has been away longest
    picks.delete();
    foreach (relearn_live[i]) if (churner.exists(relearn_live[i])) picks.push_back(i);
    if (picks.size() >= WALK_LIVE) begin
      index = picks[$urandom_range(picks.size() - 1)];
      mac = relearn_live[index];
      relearn_retire(index);
      walk_idle.push_back(mac);
      walk_idle_since[mac] = relearn_forget[mac];
      walk_left_round[mac] = sup_rounds_seen;
    end
    if (walk_idle.size() != 0 && !relearn_forget.exists(walk_idle[0]) &&
        cycle > walk_idle_since[walk_idle[0]] + 600) begin
      mac = walk_idle.pop_front();
      if (walk_left_round.exists(mac)) begin
        away = sup_rounds_seen - walk_left_round[mac];
        if (away > longest_away) longest_away = away;
        if (away > 16) long_returns++;
      end
      relearn_join(mac, 64 + k % 16);
    end
  end

  // The churners still retiring age out before the last round
  relearn_until(cycle + RELEARN_FORGET * 64 + 400);
  target = sup_rounds_seen + 1;
  while (sup_rounds_seen < target) relearn_until(cycle + 1);
  reg_write(`CRS_REG_SUP_INTERVAL, 32'd60000);
  $display("proxy walk: %0d rounds seen, %0d churners back after more than 16 rounds away, longest %0d",
           sup_rounds_seen - first_round, long_returns, longest_away);
  if (long_returns == 0) fail("no churner came back after more than 16 rounds away");
endtask

// TEST SELECTION
task automatic run_corner_test(string name, output bit found);
  found = 1;
  case (name)
    "hist_stash_overflow": test_hist_stash_overflow();
    "hist_forget_short": test_hist_forget_short();
    "hist_age_wrap": test_hist_age_wrap();
    "police_overlap": test_police_overlap();
    "sup_walk_epoch": test_sup_walk_epoch();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
