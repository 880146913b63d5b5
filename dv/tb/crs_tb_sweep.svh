// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// STALE ENTRIES AT THE SWEEP BOUND
// A node and a proxy are learned once among traffic at the highest op rate the inputs can make,
// and never seen again. Ring A and B send supervision frames at line rate, which a rule keeps off
// the host, the interlink sends at line rate to the host, and the host sends at one byte per cycle
// with a foreign SA. The entries' slots are read over and over through the table window. The ages
// read pin down the tick at which each entry reaches its forget time, to within one read. No read
// whose moment lies before that tick may find the slot empty, and every read that starts the
// table's removal bound or more after it must. Each round learns new MACs, so the entries expire
// at other points of the sweep.
localparam int SWEEP_TICK = 1024;
localparam int SWEEP_FORGET = 4;  // ticks, for nodes and proxies
localparam longint SWEEP_NODE_BOUND = 24700;  // removal after the forget time
localparam longint SWEEP_PROXY_BOUND = 48400;
localparam int SWEEP_ROUNDS = 3;
localparam int SWEEP_TAIL = 2000;  // reads past the bound
localparam int SWEEP_ROUND_CYCLES = SWEEP_FORGET * SWEEP_TICK + SWEEP_PROXY_BOUND + SWEEP_TAIL + 3000;
localparam int SWEEP_RING_CYCLES = 240;  // a 66-byte supervision frame at line rate
localparam int SWEEP_INTER_CYCLES = 224;
localparam int SWEEP_HOST_CYCLES = 60;

typedef struct {
  int        table_index;
  bit [47:0] mac;
  int        slot;
  longint    expire_low;    // the forget time is reached after this cycle
  longint    expire_high;   // and at or before this one
  longint    bound;
  longint    last_present;  // sample window start of the last read that found the entry
  longint    first_absent;  // sample window end of the first read that found it gone, -1 none
  int        reads;
  bit        done;
  string     name;
} sweep_watch_t;

sweep_watch_t sweep_watches[$];
longint sweep_delay_max[2];  // per table, cycles from the forget time to the first read without
longint sweep_dwell_max[2];  // and to the last read with the entry

initial
  for (int t = 0; t < 2; t++) begin
    sweep_delay_max[t] = -1;
    sweep_dwell_max[t] = -1;
  end

function automatic bytes_t sweep_load_frame(int port);
  bit [47:0] node;
  case (port)
    PORT_A, PORT_B: begin
      node = node_mac(72 + port);
      return make_frame(SUP_DA, node, 66, 16'h88FB, 1, take_seq(node), port == PORT_B);
    end
    PORT_INTER: return make_frame(OWN_MAC, proxy_mac(1), 60);
    default: return make_frame(proxy_mac(1), FOREIGN, 60);
  endcase
endfunction

// One slot, with the window in which its content was sampled
task automatic sweep_read(sweep_watch_t watch, output bit present, output bit [15:0] age,
                          output longint from, output longint to);
  bit [31:0] value;
  bit [31:0] words [4];
  reg_write(`CRS_REG_TBL_CMD, {5'd0, 11'(watch.slot), 14'd0, 2'(watch.table_index)});
  from = snoop_w_cycle + 1;
  do begin
    reg_read(`CRS_REG_TBL_CMD, value);
    if (cycle - from > TABLE_READ_LIMIT + 20) begin
      fail($sformatf("%s: TBL_CMD busy %0d cycles after the write", watch.name, cycle - from));
      break;
    end
  end while (value[`CRS_TBL_CMD_BUSY]);
  to = last_read_accept + 1;
  for (int k = 0; k < 4; k++) reg_read(12'(`CRS_REG_TBL_DATA + 4 * k), words[k]);
  present = words[0][0] && {words[2][15:0], words[1]} == watch.mac;
  age = words[3][15:0];
endtask

// A read of age a at a moment in [from, to] places the tick of age SWEEP_FORGET after
// from + (SWEEP_FORGET - 1 - a) ticks and at or before to + (SWEEP_FORGET - a) ticks
task automatic sweep_poll(int index);
  bit present;
  bit [15:0] age;
  longint from;
  longint to;
  longint low;
  longint high;
  sweep_read(sweep_watches[index], present, age, from, to);
  sweep_watches[index].reads++;
  if (present) begin
    low  = from + (longint'(SWEEP_FORGET) - 1 - longint'(age)) * SWEEP_TICK;
    high = to + (longint'(SWEEP_FORGET) - longint'(age)) * SWEEP_TICK;
    if (low > sweep_watches[index].expire_low) sweep_watches[index].expire_low = low;
    if (high < sweep_watches[index].expire_high) sweep_watches[index].expire_high = high;
    sweep_watches[index].last_present = from;
    if (sweep_watches[index].first_absent >= 0)
      fail($sformatf(
           "%s: read valid again at %0d after it was gone at %0d",
           sweep_watches[index].name,
           from,
           sweep_watches[index].first_absent
           ));
    if (from >= sweep_watches[index].expire_high + sweep_watches[index].bound) begin
      sweep_watches[index].done = 1;
      fail($sformatf(
           "%s: still in slot %0d at %0d, %0d cycles after its forget time, over the removal bound of %0d",
           sweep_watches[index].name,
           sweep_watches[index].slot,
           from,
           from - sweep_watches[index].expire_high,
           sweep_watches[index].bound
           ));
    end
  end else if (sweep_watches[index].first_absent < 0) begin
    sweep_watches[index].first_absent = to;
    if (to <= sweep_watches[index].expire_low)
      fail($sformatf(
           "%s: slot %0d empty by %0d, before its forget time after %0d",
           sweep_watches[index].name,
           sweep_watches[index].slot,
           to,
           sweep_watches[index].expire_low
           ));
  end
  if (!present && from >= sweep_watches[index].expire_high + sweep_watches[index].bound + SWEEP_TAIL)
    sweep_watches[index].done = 1;
endtask

task automatic sweep_learn(int table_index, bit [47:0] mac, string name);
  sweep_watch_t watch;
  bit [31:0] words[10];
  find_entry(table_index, mac, watch.slot, words);
  if (watch.slot < 0) fail($sformatf("%s: not found in its candidate slots or the stash", name));
  watch.table_index = table_index;
  watch.mac = mac;
  watch.expire_low = 0;
  watch.expire_high = 64'h7FFF_FFFF_FFFF;
  watch.bound = table_index == `CRS_TBL_NODE ? SWEEP_NODE_BOUND : SWEEP_PROXY_BOUND;
  watch.last_present = -1;
  watch.first_absent = -1;
  watch.reads = 0;
  watch.done = watch.slot < 0;
  watch.name = name;
  sweep_watches.push_back(watch);
endtask

task automatic sweep_setup();
  bit [127:0] value;
  bit [127:0] mask;
  classifier_checks = 1;
  reg_write(`CRS_REG_SUP_INTERVAL, 32'd60000);
  reg_write(`CRS_REG_NODE_FORGET, SWEEP_FORGET);
  reg_write(`CRS_REG_PROXY_FORGET, SWEEP_FORGET);
  reg_write(`CRS_REG_TICK, SWEEP_TICK);
  u_model.tick_cycles = SWEEP_TICK;
  u_model.node_forget = SWEEP_FORGET;

  // Supervision frames are forwarded only
  value = 0;
  mask = 0;
  match_flag(value, mask, `CRS_KEY_SUP, 1);
  install_rule(0, value, mask, action_of(4'b0011));

  // The supervision round that the new tick starts goes out before the load
  wait_cycles(3 * SWEEP_TICK);
  for (int p = 0; p < 3; p++) send(p, sweep_load_frame(p));
  drain(300);
endtask

task automatic test_sweep_stale();
  longint start;
  longint load_end;
  int frames[4];
  int cycles[4];
  int learn_at[4][SWEEP_ROUNDS];
  bit [47:0] node;
  bit [47:0] proxy;
  int first;
  sweep_setup();

  // Each round's node comes on A and its proxy on the interlink, a little later in the frame
  // period each round
  cycles = '{SWEEP_RING_CYCLES, SWEEP_RING_CYCLES, SWEEP_INTER_CYCLES, SWEEP_HOST_CYCLES};
  for (int p = 0; p < 4; p++) begin
    frames[p] = (SWEEP_ROUNDS * SWEEP_ROUND_CYCLES + 20000) / cycles[p];
    for (int round = 0; round < SWEEP_ROUNDS; round++)
    learn_at[p][round] = (round * SWEEP_ROUND_CYCLES + 2000) / cycles[p] + round;
  end
  set_pace(PORT_HOST, PACE_FULL, 0);
  start = cycle + 10;
  load_end = start + SWEEP_ROUNDS * SWEEP_ROUND_CYCLES + 20000;
  for (int p = 0; p < 4; p++) begin
    int round;
    round = 0;
    for (int k = 0; k < frames[p]; k++) begin
      if (round < SWEEP_ROUNDS && k == learn_at[p][round] && p == PORT_A) begin
        node = node_mac(300 + round);
        send(PORT_A, ring_frame(PORT_A, OWN_MAC, node, take_seq(node)), 0, start);
        round++;
      end else if (round < SWEEP_ROUNDS && k == learn_at[p][round] && p == PORT_INTER) begin
        send(PORT_INTER, make_frame(OWN_MAC, proxy_mac(300 + round), 60 + 24 * round), 0, start);
        round++;
      end else send(p, sweep_load_frame(p), 0, start);
    end
  end

  // Each round's entries are found once both are learned, then read until past their bounds
  for (int round = 0; round < SWEEP_ROUNDS; round++) begin
    node  = node_mac(300 + round);
    proxy = proxy_mac(300 + round);
    phase = $sformatf("waiting for the entries of sweep round %0d", round);
    while (!u_model.node_known.exists(
        node
    ) || !u_model.proxy_provisional.exists(
        proxy
    ) || u_model.proxy_provisional[proxy])
    @(posedge clk);
    wait_cycles(150);
    first = sweep_watches.size();
    sweep_learn(`CRS_TBL_NODE, node, $sformatf("node %012h", node));
    sweep_learn(`CRS_TBL_PROXY, proxy, $sformatf("proxy %012h", proxy));
    phase = $sformatf("reading the entries of sweep round %0d", round);
    while (!(sweep_watches[first].done && sweep_watches[first+1].done)) begin
      for (int w = first; w < first + 2; w++) if (!sweep_watches[w].done) sweep_poll(w);
      if (cycle > load_end) begin
        fail($sformatf("sweep round %0d still reading after the load ended", round));
        break;
      end
    end
    u_model.forget_proxy(proxy);
  end
  check_sweep();
endtask

// One line per entry, and each must have been read on both sides of its forget time
function automatic void check_sweep();
  string names[2];
  names = '{"node", "proxy"};
  foreach (sweep_watches[w]) begin
    int t;
    longint delay;
    longint dwell;
    t = sweep_watches[w].table_index;
    delay = sweep_watches[w].first_absent - sweep_watches[w].expire_low;
    dwell = sweep_watches[w].last_present - sweep_watches[w].expire_high;
    $display(
        "SWEEP %s slot %0d: forget time after %0d and by %0d, last seen at %0d, gone by %0d, %0d reads",
        sweep_watches[w].name, sweep_watches[w].slot, sweep_watches[w].expire_low,
        sweep_watches[w].expire_high, sweep_watches[w].last_present, sweep_watches[w].first_absent,
        sweep_watches[w].reads);
    if (sweep_watches[w].first_absent < 0 || sweep_watches[w].last_present < 0) begin
      fail($sformatf("%s: not read both present and gone", sweep_watches[w].name));
      continue;
    end
    if (sweep_watches[w].expire_high - sweep_watches[w].expire_low > 400)
      fail($sformatf(
           "%s: its forget time is known only to within %0d cycles",
           sweep_watches[w].name,
           sweep_watches[w].expire_high - sweep_watches[w].expire_low
           ));
    if (delay > sweep_delay_max[t]) sweep_delay_max[t] = delay;
    if (dwell > sweep_dwell_max[t]) sweep_dwell_max[t] = dwell;
  end
  for (int t = 0; t < 2; t++)
  $display(
      "SWEEP %s table: removal at most %0d cycles after the forget time, bound %0d",
      names[t],
      sweep_delay_max[t],
      t == 0 ? SWEEP_NODE_BOUND : SWEEP_PROXY_BOUND
  );
endfunction

// TEST SELECTION
task automatic run_sweep_test(string name, output bit found);
  found = 1;
  case (name)
    "sweep_stale": test_sweep_stale();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
