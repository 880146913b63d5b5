// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// STRICT PRIORITY ON EVERY OUTPUT
// An output chooses its next frame no earlier than the last beat of the frame ahead. An express
// frame is surely queued by then when its queued-by bound has passed, and then the next frame
// must be express. An express frame whose bound lies after that beat, but whose byte 23 (or last
// byte, when held) came before it, may or may not have been queued, so either class may follow.
localparam int PRIORITY_MIN_DECIDED = 8;  // per output

bit priority_all;
int priority_decided[4];
int priority_open_express[4];
int priority_open_normal[4];
int priority_choices[4];

initial priority_all = 0;

function automatic longint express_earliest(int item);
  if (u_model.items[item].held) return u_model.items[item].in_last;
  return u_model.items[item].in_header;
endfunction

function automatic void check_priority_output(int port);
  longint firsts[$];
  longint lasts[$];
  int epochs[$];
  int item_at[longint];
  int express_items[$];
  int surely;
  int maybe;
  int example;
  bit next_express;
  longint choice;
  output_frame_times(port, firsts, lasts, epochs);
  foreach (u_model.items[i]) begin
    if (!u_model.items[i].matched || u_model.items[i].out_port != port) continue;
    if (u_model.items[i].epoch != u_model.resets) continue;
    item_at[u_model.items[i].out_first] = i;
    if (u_model.items[i].express) express_items.push_back(i);
  end

  for (int f = 1; f < firsts.size(); f++) begin
    if (epochs[f-1] != epochs[f] || epochs[f] != u_model.resets) continue;
    choice = lasts[f-1];
    next_express = item_at.exists(firsts[f]) && u_model.items[item_at[firsts[f]]].express;
    priority_choices[port]++;
    surely  = 0;
    maybe   = 0;
    example = -1;
    foreach (express_items[k]) begin
      int e = express_items[k];
      if (u_model.items[e].out_first <= choice) continue;
      if (express_queued(e) <= choice) begin
        surely++;
        if (example < 0) example = e;
      end else if (express_earliest(e) <= choice) maybe++;
    end

    if (surely != 0) begin
      if (next_express) priority_decided[port]++;
      else
        fail($sformatf(
             "output %0d started a normal frame at %0d after the beat at %0d, while %0d express frames were queued (one from input %0d, byte 23 at %0d, queued by %0d, out at %0d)",
             port,
             firsts[f],
             choice,
             surely,
             u_model.items[example].src_port,
             u_model.items[example].in_header,
             express_queued(
                 example
             ),
             u_model.items[example].out_first
             ));
    end else if (maybe != 0) begin
      if (next_express) priority_open_express[port]++;
      else priority_open_normal[port]++;
    end
  end
endfunction

function automatic void check_priority_all();
  for (int port = 0; port < 4; port++) begin
    check_priority_output(port);
    $display(
        "output %0d: %0d choices, %0d with express surely queued, open %0d express and %0d normal",
        port, priority_choices[port], priority_decided[port], priority_open_express[port],
        priority_open_normal[port]);
    if (priority_decided[port] < PRIORITY_MIN_DECIDED)
      fail($sformatf(
           "output %0d met %0d choices with an express frame surely queued, %0d wanted",
           port,
           priority_decided[port],
           PRIORITY_MIN_DECIDED
           ));
  end
endfunction

// Every input sends normal and express frames to three outputs at line rate, so each output is
// offered three times what it can send. Express frames from the interlink are of a predicted
// type (cut through) or not (held toward the ring), and host frames are always held.
localparam int PRIORITY_FRAMES = 120;  // per input

function automatic bytes_t priority_frame(int port, bit express);
  bit [47:0] da;
  bit [47:0] sa;
  bit [15:0] etype;
  int length;
  int roll;
  roll   = $urandom_range(7);
  etype  = express ? ($urandom_range(1) ? 16'h88B8 : 16'h88CC) : 16'h0800;
  length = express ? 60 + $urandom_range(140) : 60 + $urandom_range(440);
  case (port)
    PORT_A, PORT_B: begin
      da = roll < 5 ? MCAST : (roll == 5 ? UNKNOWN_1 : OWN_MAC);
      sa = node_mac(170 + 2 * port + express);
      return ring_frame(port, da, sa, take_seq(sa), length, etype);
    end
    PORT_INTER: begin
      da = roll < 5 ? MCAST : (roll == 5 ? UNKNOWN_1 : OWN_MAC);
      return make_frame(da, proxy_mac(1 + express), length, etype);
    end
    default: begin
      da = roll < 5 ? MCAST : (roll == 5 ? UNKNOWN_1 : node_mac(1));
      return make_frame(da, OWN_MAC, length, etype);
    end
  endcase
endfunction

task automatic test_express_priority_all();
  bit [127:0] value;
  bit [127:0] mask;
  longint start;
  express_room();
  learn_tables(1, 2);
  u_model.queue_drops_allowed = 1;
  priority_all = 1;

  value = 0;
  mask = 0;
  match_etype(value, mask, 16'h88B8);
  install_rule(0, value, mask, action_of(4'hF, 1));
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h88CC);
  install_rule(1, value, mask, action_of(4'hF, 1));

  start = cycle + 20;
  for (int k = 0; k < PRIORITY_FRAMES; k++)
    for (int p = 0; p < 4; p++) send(p, priority_frame(p, $urandom_range(5) == 0), 0, start);
endtask

// TRUNCATED FRAMES
// Frames of 1,600 to 2,000 bytes come one at a time on each input and match a policed rule.
// RX_TRUNC and RULE_BYTES are read over and over from before the cut at byte 1,537 until well
// after the last beat, so reads fall both between the cut and the last beat, where RX_TRUNC must
// not show the frame yet, and past the bound after the last beat, where it must. The rule's bytes
// and the policer's charge are those of the 1,536 bytes kept.
localparam bit [15:0] TRUNC_TYPE = 16'h9000;
localparam int TRUNC_ROUNDS = 2;
localparam int TRUNC_MIN_EARLY = 6;  // reads wanted between the cut and the last beat, per frame

int in_beats[4];
int in_ends[4];
longint in_kept_cycle[4];  // beat of byte 1,535, the last byte kept
longint in_cut_cycle[4];
longint in_last_cycle[4];

initial
  foreach (in_beats[p]) begin
    in_beats[p] = 0;
    in_ends[p]  = 0;
  end

always @(posedge clk) begin
  for (int p = 0; p < 4; p++) begin
    if (!rst_n) in_beats[p] = 0;
    else if (in_tvalid[p] && in_tready[p]) begin
      in_beats[p]++;
      if (in_beats[p] == 1536) in_kept_cycle[p] = cycle;
      if (in_beats[p] == 1537) in_cut_cycle[p] = cycle;
      if (in_tlast[p]) begin
        in_last_cycle[p] = cycle;
        in_ends[p]++;
        in_beats[p] = 0;
      end
    end
  end
end

// A held copy of a truncated frame is dropped when ring A comes to it, which with A idle is
// within 256 cycles starting 96 after the last beat, and never before the last byte kept
task automatic trunc_held_check(int port, longint accepts[$], bit [31:0] values[$],
                                int unsigned count_before);
  int checked;
  checked = 0;
  foreach (accepts[k]) begin
    if (accepts[k] < in_kept_cycle[port] && values[k] != count_before)
      fail($sformatf(
           "DROP_HELD_ERR[0] read %0d at %0d, before the last byte kept at %0d",
           values[k],
           accepts[k],
           in_kept_cycle[port]
           ));
    if (accepts[k] > in_last_cycle[port] + WINDOW_END + 256) begin
      checked++;
      if (values[k] != count_before + 1)
        fail($sformatf(
             "DROP_HELD_ERR[0] read %0d at %0d, %0d expected after the last beat at %0d",
             values[k],
             accepts[k],
             count_before + 1,
             in_last_cycle[port]
             ));
    end
  end
  if (checked == 0) fail("no DROP_HELD_ERR read after its bound");
endtask

task automatic test_trunc_counts();
  bit [127:0] value;
  bit [127:0] mask;
  bytes_t frame;
  bit [47:0] source;
  longint accepts[$];
  longint held_accepts[$];
  bit [31:0] held_values[$];
  bit [31:0] read_value;
  int unsigned held_before;
  longint stop;
  int ends;
  int length;
  int early;
  int late;
  int trunc_index;
  int held_index;
  classifier_checks = 1;
  learn_tables(1, 1);
  value = 0;
  mask  = 0;
  match_etype(value, mask, TRUNC_TYPE);
  install_rule(0, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(0, 1000000, 1000, 30000);
  held_index = `CRS_EV_OUT_BASE(PORT_A) + `CRS_EV_DROP_HELD_ERR;
  watch_start();

  for (int round = 0; round < TRUNC_ROUNDS; round++) begin
    for (int p = 0; p < 4; p++) begin
      length = 1600 + $urandom_range(400);
      source = node_mac(180 + p);
      case (p)
        PORT_A, PORT_B: frame = ring_frame(p, MCAST, source, take_seq(source), length, TRUNC_TYPE);
        PORT_INTER: frame = make_frame(MCAST, proxy_mac(1), length, TRUNC_TYPE);
        default: frame = make_frame(MCAST, OWN_MAC, length, TRUNC_TYPE);
      endcase
      trunc_index = 16 * p + `CRS_EV_RX_TRUNC;
      ends = in_ends[p];
      accepts.delete();
      held_accepts.delete();
      held_values.delete();
      held_before = u_model.count[held_index];
      send(p, frame);

      // Reads until the last beat, then past the bound
      stop = -1;
      while (stop < 0 || cycle < stop) begin
        watch_read(trunc_index);
        accepts.push_back(last_read_accept);
        if ($urandom_range(3) == 0) watch_read(`CRS_EV_N + 1);
        if (p >= PORT_INTER) begin
          reg_read(12'(`CRS_REG_COUNTER + 4 * held_index), read_value);
          held_accepts.push_back(last_read_accept);
          held_values.push_back(read_value);
        end
        if (stop < 0 && in_ends[p] != ends)
          stop = in_last_cycle[p] + WINDOW_END + (p >= PORT_INTER ? 256 + 40 : 40);
      end
      early = 0;
      late  = 0;
      foreach (accepts[k]) begin
        if (accepts[k] > in_cut_cycle[p] && accepts[k] < in_last_cycle[p]) early++;
        if (accepts[k] >= in_last_cycle[p] + WINDOW_END) late++;
      end
      $display("input %0d: %0d bytes, cut at %0d, last beat at %0d, %0d reads between, %0d after",
               p, length, in_cut_cycle[p], in_last_cycle[p], early, late);
      if (early < TRUNC_MIN_EARLY || late == 0)
        fail($sformatf(
             "input %0d: %0d reads between the cut and the last beat, %0d after the bound",
             p,
             early,
             late
             ));
      if (p >= PORT_INTER) trunc_held_check(p, held_accepts, held_values, held_before);
      wait_cycles(200);
    end
  end
  watch_settle();
  check_policer(0);
  if (u_model.rule_bytes[0] != 4 * TRUNC_ROUNDS * 1536)
    fail($sformatf(
         "the model counts %0d rule bytes for %0d truncated frames",
         u_model.rule_bytes[0],
         4 * TRUNC_ROUNDS
         ));
  $display("counter watch: %0d bounded reads", watch_checked);
endtask

// QUEUE DROPS AND OUTPUT COUNTERS UNDER LOAD
// Every output is offered three times its rate, as in the priority test, with bad FCS on some
// ring frames. TX_FRAMES and TX_ERR are read against the frames seen ending at the outputs, and
// DROP_EXPRESS and DROP_NORMAL against the byte 23 of the frames each output refused, which are
// known only once the outputs have been matched, so those reads are checked at the end.
localparam int LOAD_FRAMES = 70;  // per input
localparam int LOAD_MIN_OPEN = 20;  // drop reads that met a refusal inside its bound

bit drop_timing;
watch_read_t drop_reads[$];

initial drop_timing = 0;

function automatic int load_pick();
  int out_port;
  out_port = $urandom_range(3);
  case ($urandom_range(
      5
  ))
    0, 1: return `CRS_EV_OUT_BASE(out_port) + `CRS_EV_DROP_NORMAL;
    2: return `CRS_EV_OUT_BASE(out_port) + `CRS_EV_DROP_EXPRESS;
    3: return `CRS_EV_OUT_BASE(out_port) + `CRS_EV_TX_FRAMES;
    4: return `CRS_EV_OUT_BASE(out_port) + `CRS_EV_TX_ERR;
    default: return watch_pick();
  endcase
endfunction

task automatic load_read(int index);
  watch_read(index);
  if (index >=
      `CRS_EV_OUT_BASE(0)
      && index < `CRS_EV_GLOBAL_BASE &&
          (index % 8 == `CRS_EV_DROP_NORMAL || index % 8 == `CRS_EV_DROP_EXPRESS))
    drop_reads.push_back(watch_reads[$]);
endtask

task automatic test_counters_load();
  bit [127:0] value;
  bit [127:0] mask;
  bytes_t frame;
  bit express;
  longint start;
  express_room();
  learn_tables(1, 2);
  u_model.queue_drops_allowed = 1;
  drop_timing = 1;
  value = 0;
  mask = 0;
  match_etype(value, mask, 16'h88B8);
  install_rule(0, value, mask, action_of(4'hF, 1));
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h88CC);
  install_rule(1, value, mask, action_of(4'hF, 1));
  watch_start();

  start = cycle + 20;
  for (int k = 0; k < LOAD_FRAMES; k++)
    for (int p = 0; p < 4; p++) begin
      express = $urandom_range(5) == 0;
      frame   = priority_frame(p, express);
      send(p, frame, p < 2 && $urandom_range(7) == 0, start);
    end
  do load_read(load_pick()); while (!sources_idle());
  drain();
  for (int i = 0; i < WATCH_WORDS; i++) load_read(i);
  watch_settle();
  $display("counter watch: %0d bounded reads, %0d with an open band, %0d untimed reads",
           watch_checked, watch_open, watch_untimed);
endtask

// Byte 23 cycles of the frames an output refused in one class: those the model knew at the
// frame's end, and those found missing once the outputs were matched
function automatic void refused_cycles(int out_port, bit express, output longint cycles[$]);
  cycles.delete();
  foreach (u_model.refused_header[out_port][k])
  if (u_model.refused_express[out_port][k] == express)
    cycles.push_back(u_model.refused_header[out_port][k]);
  foreach (u_model.items[i]) begin
    if (u_model.items[i].matched || u_model.items[i].out_port != out_port) continue;
    if (u_model.items[i].epoch != u_model.resets || u_model.items[i].group != 0) continue;
    if (u_model.items[i].either != 0 || !u_model.items[i].optional) continue;
    if (u_model.items[i].express != express) continue;
    cycles.push_back(u_model.items[i].in_header);
  end
  cycles.sort();
endfunction

function automatic void check_drop_reads();
  longint cycles[2][4][$];
  int low;
  int high;
  int open;
  int out_port;
  bit express;
  for (int o = 0; o < 4; o++) begin
    refused_cycles(o, 0, cycles[0][o]);
    refused_cycles(o, 1, cycles[1][o]);
    $display("output %0d refused %0d normal and %0d express frames", o, cycles[0][o].size(),
             cycles[1][o].size());
  end
  open = 0;
  foreach (drop_reads[r]) begin
    out_port = (drop_reads[r].index - `CRS_EV_OUT_BASE(0)) / 8;
    express = drop_reads[r].index % 8 == `CRS_EV_DROP_EXPRESS;
    low = 0;
    high = 0;
    foreach (cycles[express][out_port][k]) begin
      if (cycles[express][out_port][k] <= drop_reads[r].accepted - WINDOW_HEADER) low++;
      if (cycles[express][out_port][k] <= drop_reads[r].accepted) high++;
    end
    if (low != high) open++;
    if (drop_reads[r].value < low || drop_reads[r].value > high)
      fail($sformatf(
           "%s read %0d, accepted at cycle %0d, refusals between %0d and %0d",
           counter_names[drop_reads[r].index],
           drop_reads[r].value,
           drop_reads[r].accepted,
           low,
           high
           ));
  end
  $display("queue drop reads: %0d, %0d of them met a refusal inside its bound", drop_reads.size(),
           open);
  if (open < LOAD_MIN_OPEN)
    fail($sformatf(
         "%0d queue drop reads met a refusal inside its bound, %0d wanted", open, LOAD_MIN_OPEN));
endfunction

// HISTORY STASH VICTIM
// Three sets of sources, each sharing its four candidate rows, fill the ways and the eight stash
// slots that the table shares. The victim of a full stash is its entry with the oldest update,
// whatever its set, however late it entered the stash, and even when the entry coming from the
// ways is older still. Members send one at a time, nine ticks apart, so that no two updates share
// a tick. Short node forget times keep the node table, where the same MACs collide, from
// refusing them.
localparam bit [47:0] VICTIM_BASE_X = 48'h06_51_62_73_84_95;
localparam bit [47:0] VICTIM_BASE_Y = 48'h06_5A_6B_7C_8D_9E;
localparam bit [47:0] VICTIM_BASE_Z = 48'h06_37_48_59_6A_7B;
localparam int VICTIM_SPACING = 600;
localparam int VICTIM_NODE_FORGET = 3;  // ticks

bit [47:0] victim_x  [$];
bit [47:0] victim_y  [$];
bit [47:0] victim_z  [$];
bit [15:0] victim_seq[bit [47:0]];

// A frame from one member, a new sequence each time unless repeat is set
task automatic victim_send(bit [47:0] mac, bit repeat_last = 0);
  int port;
  longint stop;
  int ends;
  if (!victim_seq.exists(mac)) victim_seq[mac] = 16'd500;
  else if (!repeat_last) victim_seq[mac] += 16'd100;
  port = $urandom_range(1);
  ends = in_ends[port];
  send(port, ring_frame(port, OWN_MAC, mac, victim_seq[mac], 60 + $urandom_range(40)));
  while (in_ends[port] == ends) watch_read(`CRS_EV_GLOBAL_BASE + `CRS_EV_STASH_OVF);
  stop = in_last_cycle[port] + WINDOW_END + 20;
  while (cycle < stop) watch_read(`CRS_EV_GLOBAL_BASE + `CRS_EV_STASH_OVF);
  wait_cycles(VICTIM_SPACING);
endtask

function automatic string victim_name(bit [47:0] mac);
  foreach (victim_x[i]) if (victim_x[i] == mac) return $sformatf("X%0d", i + 1);
  foreach (victim_y[i]) if (victim_y[i] == mac) return $sformatf("Y%0d", i + 1);
  foreach (victim_z[i]) if (victim_z[i] == mac) return $sformatf("Z%0d", i + 1);
  return $sformatf("%012h", mac);
endfunction

// Every candidate slot of the three sets and every stash slot hold what the model places there
task automatic victim_read_slots(string when);
  window_t words;
  bit [47:0] bases[3];
  bit [47:0] expected;
  bit expected_valid;
  longint read_cycle;
  int slot;
  int key;
  string held;
  bases = '{VICTIM_BASE_X, VICTIM_BASE_Y, VICTIM_BASE_Z};
  u_model.now = cycle;
  u_model.hist_exact_settle();
  held = "";
  for (int s = 0; s < 20; s++) begin
    if (s < 12) begin
      key = 256 * (s % 4) + crs_table_hash_pkg::table_row(bases[s/4], s % 4, `CRS_HIST_ROW_W);
      slot = key;
      expected_valid = u_model.hist_slot.exists(key) && u_model.hist_live(u_model.hist_slot[key]);
      expected = expected_valid ? u_model.hist_slot[key] : 48'd0;
    end else begin
      slot = (4 << `CRS_HIST_ROW_W) + s - 12;
      expected_valid = u_model.hist_stash_used[s-12] && u_model.hist_live(u_model.hist_stash[s-12]);
      expected = expected_valid ? u_model.hist_stash[s-12] : 48'd0;
      held = {held, " ", expected_valid ? victim_name(expected) : "-"};
    end
    read_cycle = cycle;
    table_window_read(`CRS_TBL_HISTORY, slot, words);
    if (words[0][0] != expected_valid || (expected_valid && window_mac(words) != expected))
      fail($sformatf(
           "%s: history slot %0d holds %s, %s expected",
           when,
           slot,
           words[0][0] ? victim_name(
               window_mac(words)
           ) : "nothing",
           expected_valid ? victim_name(
               expected
           ) : "nothing"
           ));
    else if (expected_valid) stash_check_entry(expected, words, read_cycle, 1);
  end
  $display("%s: stash holds%s", when, held);
endtask

task automatic victim_expect(bit [47:0] gone, int overwrites, string when);
  if (u_model.hist_live(gone))
    fail($sformatf("%s: the model still holds %s", when, victim_name(gone)));
  if (u_model.history_overwrites != overwrites)
    fail($sformatf(
         "%s: the model counts %0d overwrites, %0d expected",
         when,
         u_model.history_overwrites,
         overwrites
         ));
  expect_count(`CRS_EV_GLOBAL_BASE + `CRS_EV_STASH_OVF, overwrites);
  victim_read_slots(when);
endtask

task automatic test_hist_stash_victim();
  colliding(VICTIM_BASE_X, 8, victim_x);
  colliding(VICTIM_BASE_Y, 11, victim_y);
  colliding(VICTIM_BASE_Z, 5, victim_z);
  check_apart(VICTIM_BASE_X, VICTIM_BASE_Y);
  check_apart(VICTIM_BASE_X, VICTIM_BASE_Z);
  check_apart(VICTIM_BASE_Y, VICTIM_BASE_Z);
  table_timing();
  reg_write(`CRS_REG_NODE_FORGET, VICTIM_NODE_FORGET);
  u_model.node_forget = VICTIM_NODE_FORGET;
  if (u_model.history.size() != 0) fail("history entries before the test");
  u_model.history_exact = 1;
  watch_start();

  // Z and X fill their ways first, so their entries are the oldest
  for (int k = 0; k < 4; k++) victim_send(victim_z[k]);
  for (int k = 0; k < 4; k++) victim_send(victim_x[k]);

  // Y1 to Y5 go to the stash, then X1 to X3, which are older
  for (int k = 0; k < 9; k++) victim_send(victim_y[k]);
  for (int k = 4; k < 7; k++) victim_send(victim_x[k]);
  victim_expect(48'd0, 0, "stash full");
  read_register_expect(`CRS_REG_HIST_STASH, 32'h0808, "HIST_STASH with a full stash");

  // Y10 sends Y6 to the stash, where X1 of the other set is the oldest
  victim_send(victim_y[9]);
  victim_expect(victim_x[0], 1, "after Y10");

  // Z5 sends Z1 to the stash. Z1 is older than every stash entry and still takes X2's slot.
  victim_send(victim_z[4]);
  victim_expect(victim_x[1], 2, "after Z5");
  if (!u_model.hist_live(victim_z[0])) fail("the model lost Z1");

  // Z1 refreshed trades places with Z2, which enters the stash last but is now its oldest
  victim_send(victim_z[0]);
  victim_expect(48'd0, 2, "after Z1 again");
  victim_send(victim_x[7]);
  victim_expect(victim_z[1], 3, "after X8");

  // Y11 sends Y7 to the stash and overwrites X3
  victim_send(victim_y[10]);
  victim_expect(victim_x[2], 4, "after Y11");

  // The overwritten X1 is new again. Y2 is still a duplicate, which writes nothing, so it keeps
  // its age and stays in the stash.
  victim_send(victim_x[0], 1);
  victim_send(victim_y[1], 1);
  expect_count(`CRS_EV_GLOBAL_BASE + `CRS_EV_STASH_OVF, u_model.history_overwrites);
  victim_read_slots("at the end");
  watch_settle();
  $display("counter watch: %0d bounded reads, %0d with an open band", watch_checked, watch_open);
endtask

function automatic void check_bounds();
  if (priority_all) check_priority_all();
  if (drop_timing) check_drop_reads();
endfunction

// TEST SELECTION
task automatic run_bound_test(string name, output bit found);
  found = 1;
  case (name)
    "express_priority_all": test_express_priority_all();
    "trunc_counts": test_trunc_counts();
    "counters_load": test_counters_load();
    "hist_stash_victim": test_hist_stash_victim();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
