// Transaction-level reference model of the RedBox forwarding rules.
module crs_ref_model;

  typedef byte unsigned bytes_t[$];

  // PORTS AND DIRECTIONS
  localparam int PORT_A = 0;
  localparam int PORT_B = 1;
  localparam int PORT_INTER = 2;
  localparam int PORT_HOST = 3;
  localparam int DIR_FWD = 0;
  localparam int DIR_INTER = 1;
  localparam int DIR_HOST = 2;

  // END STATUS
  localparam int ST_GOOD = 0;
  localparam int ST_BAD_FCS = 1;
  localparam int ST_SIZE_ERR = 2;
  localparam int ST_TRUNC = 3;

  // COUNTER INDICES
  localparam int EV_N = 112;
  localparam int RX_FRAMES = 0;
  localparam int RX_BAD_FCS = 1;
  localparam int RX_SIZE_ERR = 2;
  localparam int RX_RUNT = 3;
  localparam int RX_TRUNC = 4;
  localparam int RX_BAD_PATH = 5;
  localparam int RX_UNTAGGED = 6;
  localparam int RX_OWN = 8;
  localparam int DUP_FWD = 9;
  localparam int DUP_INTER = 10;
  localparam int DUP_HOST = 11;
  localparam int MODE_DROP = 12;
  localparam int SA_DROP = 13;
  localparam int LOCAL_DROP = 14;
  localparam int REBOOT_DROP = 15;
  localparam int TX_FRAMES = 0;
  localparam int TX_ERR = 1;
  localparam int DROP_EXPRESS = 2;
  localparam int DROP_NORMAL = 3;
  localparam int DROP_HELD_ERR = 4;
  localparam int PRED_MISMATCH = 5;
  localparam int BEHIND = 96;
  localparam int TWIN_LOSS = 97;
  localparam int NODE_REFUSED = 99;
  localparam int PROXY_REFUSED = 100;
  localparam int NO_TARGET = 101;
  localparam int STASH_OVF = 98;
  localparam int CLS_DROP = 7;
  localparam int SUP_TX = 102;
  localparam int SUP_RX = 103;

  localparam int MAX_FRAME = 1536;
  localparam int MIN_FRAME = 60;
  localparam int PROXY_ENTRIES = 512;
  localparam int NODE_ENTRIES = 256;

  // Header tests of twins closer than this may issue in either order
  localparam longint TWIN_RACE_CYCLES = 16;

  // EXPECTED OUTPUT FRAMES
  typedef struct {
    int     out_port;
    int     src_port;
    bytes_t data;
    bit     error;
    bit     optional;   // may be missing (reset, or a queue drop where allowed)
    int     group;      // nonzero: exactly one item of the group is sent
    longint in_first;   // input byte 0 cycle
    longint in_header;  // input byte 23 cycle
    longint in_last;    // input last byte cycle
    string  path;
    string  kind;
    bit     held;
    bit     latency;    // latency is checked against the target
    bit     matched;
    longint out_first;
    int     epoch;      // reset count when predicted
    int     either;     // nonzero: frame decided in a mode race, see the either records
    int     seq_at;     // offset of an inserted sequence number with a tolerance, else -1
    int     seq_down;   // the sequence may be this much lower
    int     seq_up;     // or this much higher
    bit     express;
    int     rule;       // winning rule, -1 for the default action
  } item_t;

  item_t         items                                                    [$];

  // CONFIGURATION
  bit     [47:0] own_mac;
  bit            ring_on;
  bit            redbox_on;
  bit     [ 2:0] net_id;
  bit            reboot_active;
  bit            queue_drops_allowed;
  bit            latency_marking;
  int            tick_cycles;
  int            hist_forget;
  int            node_forget;
  int            maxf_normal;
  longint        now;  // cycle of the current call, kept by the testbench

  // TABLES
  typedef struct {
    bit [15:0] base;
    bit [63:0] map[3];
  } history_t;

  history_t        history          [bit [47:0]];
  longint          history_stamp    [bit [47:0]];
  bit              node_known       [bit [47:0]];
  longint          node_stamp       [bit [47:0]];
  bit       [15:0] proxy_seq        [bit [47:0]];
  bit              proxy_provisional[bit [47:0]];
  bit       [15:0] node_seq;

  typedef struct {
    bit        valid;
    bit [47:0] source;
    bit [15:0] seq;
    bit [2:0]  dirs;
    bit        ahead;
    bit [2:0]  twin_dirs;  // directions taken that a twin also wanted
    longint    header_cycle;
  } pending_t;

  pending_t pending[2];

  // HASHED TABLE SLOTS
  // Node and proxy entries are placed as the specification's hashes place them, so that a set
  // whose candidates and stash are full refuses the next MAC. Slots are keyed way * 256 + row.
  localparam int TABLE_NODE = 0;
  localparam int TABLE_PROXY = 1;
  localparam int STASH_ENTRIES = 8;
  localparam int NODE_ROW_BITS = 7;
  localparam int PROXY_ROW_BITS = 8;

  typedef struct {
    bit [47:0] slot[int];
    bit [47:0] stash[$];
  } placement_t;

  placement_t placement[2];

  // IN-FLIGHT FRAME PER INPUT
  typedef struct {
    bit        active;
    bit        discard;
    bit [3:0]  mask;
    bit        has_tag;
    bit        vlan;
    bit [47:0] da;
    bit [47:0] sa;
    bit [15:0] seq;
    bit [15:0] etype;
    bit        new_proxy;
    bit        learn_node;
    int        predicted;     // predicted stream length, 0 when unknown
    bit [3:0]  refused;
    int        race_group;
    bit        race_fwd;      // lost the forward direction to a twin that may have come second
    int        either;
    int        seq_down;
    int        seq_up;
    longint    first_cycle;
    longint    header_cycle;
    int        rule;          // winning rule, -1 for the default action
    bit        express;
    bit        policed;       // passed a policer check, debited at the end
    bit        police_open;   // policer outcome not callable, kept as a pass
    bit [3:0]  admit_either;  // outputs whose admission the model cannot call
  } flight_t;

  flight_t flight[4];
  bit discard_next[4];
  bit [3:0] refuse_next[4];  // outputs that refuse the next frame of an input

  int unsigned count[EV_N];
  int held_error_free[4];  // held error frames that a full queue may have refused instead
  longint refused_header[4][$];  // byte 23 cycle of each frame an output surely refused
  bit refused_express[4][$];
  bit dup_race;  // a twin race left the per-port duplicate counters free
  int next_group;
  int resets;
  int age_ambiguous;  // lookups too close to a forget time to call
  bit history_unsure[bit [47:0]];  // possibly overwritten by a full set's overflow

  // MODE RACE
  // While a MODE write is in flight a header is decided under both modes. When
  // the two differ, the frame gets an either record and items for both.
  typedef struct {
    int       port;
    bit [3:0] new_mask;
    bit [3:0] alt_mask;
    bit       new_drop;
    bit       alt_drop;
    bit       police;         // open policer check, alt_mask is the drop
    int       police_rule;
    int       police_length;  // stream length counted in RULE_BYTES at the end
  } either_t;

  bit      mode_window;
  bit      alt_ring_on;
  bit      alt_redbox_on;
  either_t eithers       [$];
  int      node_seq_down;
  int      node_seq_up;
  int      proxy_seq_down[bit [47:0]];
  int      proxy_seq_up  [bit [47:0]];

  // CLASSIFIER
  localparam int RULES = 32;
  localparam int ACT_VALID = 0;
  localparam int ACT_EXPRESS = 8;
  localparam int ACT_HOST = 9;
  localparam int ACT_SKIP_DUP = 10;
  localparam int ACT_DROP = 11;
  localparam int ACT_POLICE = 12;
  localparam bit [12:0] DEFAULT_RESET = 13'h00F0;

  typedef struct {
    bit [127:0] value;
    bit [127:0] mask;
    bit [12:0]  action;
  } rule_t;

  rule_t rules[RULES];
  rule_t alt_rules[RULES];  // rules before a commit in flight
  bit [12:0] default_action;
  bit [12:0] alt_default_action;
  bit rule_window;  // a commit is in flight, headers may see either rule set
  int rule_race_mixed;  // racing headers whose two decisions count differently
  int unsigned rule_frames[RULES];
  int unsigned rule_bytes[RULES];
  int unsigned rule_policed[RULES];

  // POLICERS
  // Levels and rates are kept in 2^-16 bytes. The design refills every 32
  // cycles at a phase the model does not know, and checks and debits some
  // cycles after the byte the testbench sees, so every check is made against a
  // band around the model level. A check that falls inside the band cannot be
  // called and is counted in police_ambiguous, which fails the test.
  localparam longint PEAK_DEPTH = 1566;
  localparam longint REFILL_CYCLES = 32;
  localparam longint HEADER_SLACK = 42;  // byte 23 to the policer check
  localparam longint END_SLACK = 66;  // tlast to the debit
  localparam longint ONE_BYTE = 65536;

  longint      pol_sigma           [RULES];
  longint      pol_rho             [RULES];
  longint      pol_peak            [RULES];
  longint      pol_level           [RULES] [2];
  longint      pol_stamp           [RULES];
  longint      pol_debit_cycle     [RULES] [$];
  longint      pol_debit_amount    [RULES] [$];
  longint      pol_pass_cycle      [RULES] [4];
  longint      pol_pass_low        [RULES] [4];
  int          police_ambiguous;
  int unsigned policed_total;
  longint      pol_slack           [RULES] [2];  // how far the level may lie above pol_level

  // OPEN POLICER CHECKS
  // With police_open_on set, a check that cannot be called is decided as a pass and given an
  // either record whose other outcome is the policer drop. The frame's outputs at the end of the
  // test say which one happened. Until then the level may lie one debit higher, kept in
  // pol_slack, which the cap at the bucket depth takes away again.
  bit          police_open_on;
  longint      police_frame_wire;  // largest wire bytes of a frame the test sends
  int          police_decided_pass;
  int          police_decided_drop;
  int          police_open_frames;
  int          police_unresolved;  // open checks whose frame had no output either way
  longint      police_min_frame_cycles;  // fewest cycles from byte 0 to the last byte of a frame
  int          police_sync_errors;

  // The level of a bucket is pol_level plus the wire bytes of the open frames that were dropped,
  // as long as the bucket's cap has not acted since. RULE_POLICED tells how many were dropped.
  longint      pol_open_wire       [RULES] [$];
  bit          pol_open_capped     [RULES] [2];
  int          pol_open_drops      [RULES];  // open frames found dropped by earlier syncs
  longint      passed_cycle        [RULES] [$];  // header cycle of each debited frame
  longint      passed_wire         [RULES] [$];
  longint      pol_written         [RULES] [$];  // cycle of each policer write

  int unsigned saved_rule_frames   [RULES];
  int unsigned saved_rule_policed  [RULES];
  longint      saved_pol_level     [RULES] [2];
  longint      saved_pol_stamp     [RULES];
  int          saved_ambiguous;
  int unsigned saved_policed_total;

  function automatic void cls_reset();
    foreach (rules[r]) begin
      rules[r] = '{default: 0};
      rule_frames[r] = 0;
      rule_bytes[r] = 0;
      rule_policed[r] = 0;
      pol_sigma[r] = 0;
      pol_rho[r] = 0;
      pol_peak[r] = 0;
      pol_level[r][0] = 0;
      pol_level[r][1] = 0;
      pol_slack[r][0] = 0;
      pol_slack[r][1] = 0;
      pol_open_wire[r].delete();
      pol_open_capped[r][0] = 0;
      pol_open_capped[r][1] = 0;
      pol_open_drops[r] = 0;
      pol_stamp[r] = 0;
      pol_debit_cycle[r].delete();
      pol_debit_amount[r].delete();
      passed_cycle[r].delete();
      passed_wire[r].delete();
      for (int p = 0; p < 4; p++) pol_pass_cycle[r][p] = -1;
    end
    alt_rules = rules;
    default_action = DEFAULT_RESET;
    alt_default_action = DEFAULT_RESET;
    rule_window = 0;
    policed_total = 0;
  endfunction

  // The mode race decides a header twice and keeps the second decision
  function automatic void cls_save();
    saved_rule_frames = rule_frames;
    saved_rule_policed = rule_policed;
    saved_pol_level = pol_level;
    saved_pol_stamp = pol_stamp;
    saved_ambiguous = police_ambiguous;
    saved_policed_total = policed_total;
  endfunction

  function automatic void cls_restore();
    rule_frames = saved_rule_frames;
    rule_policed = saved_rule_policed;
    pol_level = saved_pol_level;
    pol_stamp = saved_pol_stamp;
    police_ambiguous = saved_ambiguous;
    policed_total = saved_policed_total;
  endfunction

  function automatic longint count_signature();
    longint sum;
    longint weight;
    sum = 0;
    foreach (count[n]) begin
      weight = longint'(n);
      sum += longint'(count[n]) * (weight + 1);
    end
    foreach (rule_frames[r]) begin
      weight = longint'(r);
      sum += 7919 * (longint'(rule_frames[r]) + 3 * longint'(rule_policed[r])) * (weight + 1);
    end
    return sum;
  endfunction

  // Lowest valid matching rule wins, else the default action without police
  function automatic bit [12:0] classify(int port, bit [127:0] key);
    bit [12:0] action;
    int hit;
    hit = rule_match(key);
    flight[port].rule = hit;
    flight[port].policed = 0;
    if (hit < 0) begin
      action = default_action;
      action[ACT_POLICE] = 0;
    end else begin
      action = rules[hit].action;
      rule_frames[hit]++;
    end
    flight[port].express = action[ACT_EXPRESS];
    return action;
  endfunction

  // Egress mask and host copy on the directions of a ring frame
  function automatic bit [2:0] cls_directions(int port, bit [2:0] wanted, bit [12:0] action);
    bit [3:0] mask;
    mask = action[7:4];
    if (!mask[1-port]) wanted[DIR_FWD] = 0;
    if (!mask[PORT_INTER]) wanted[DIR_INTER] = 0;
    if (!mask[PORT_HOST]) wanted[DIR_HOST] = 0;
    if (action[ACT_HOST]) wanted[DIR_HOST] = 1;
    return wanted;
  endfunction

  function automatic bit [3:0] cls_outputs(int port, bit [3:0] outputs, bit [12:0] action);
    outputs = outputs & action[7:4];
    if (action[ACT_HOST] && port != PORT_HOST) outputs[PORT_HOST] = 1;
    return outputs;
  endfunction

  function automatic void police_advance(int r, longint t);
    longint depth[2];
    longint rate [2];
    if (t <= pol_stamp[r]) return;
    depth[0] = pol_sigma[r];
    depth[1] = PEAK_DEPTH * ONE_BYTE;
    rate[0]  = pol_rho[r];
    rate[1]  = pol_peak[r];
    for (int b = 0; b < 2; b++) begin
      longint high;
      high = pol_level[r][b] + pol_slack[r][b] + rate[b] * (t - pol_stamp[r]);
      if (high > depth[b]) begin
        if (pol_open_wire[r].size() != 0) pol_open_capped[r][b] = 1;
        high = depth[b];
      end
      if (pol_level[r][b] < depth[b]) begin
        pol_level[r][b] += rate[b] * (t - pol_stamp[r]);
        if (pol_level[r][b] > depth[b]) pol_level[r][b] = depth[b];
      end
      pol_slack[r][b] = high > pol_level[r][b] ? high - pol_level[r][b] : 0;
    end
    pol_stamp[r] = t;
  endfunction

  function automatic void police_write(int r, int sigma, int rho, int peak);
    police_advance(r, now);
    pol_sigma[r] = longint'(sigma) * ONE_BYTE;
    pol_rho[r] = longint'(rho);
    pol_peak[r] = longint'(peak);
    pol_level[r][0] = pol_sigma[r];
    pol_level[r][1] = PEAK_DEPTH * ONE_BYTE;
    pol_slack[r][0] = 0;
    pol_slack[r][1] = 0;
    pol_open_capped[r][0] = 1;
    pol_open_capped[r][1] = 1;
    pol_stamp[r] = now;
    pol_written[r].push_back(now);
  endfunction

  // Debits whose op may not have reached the policer yet
  function automatic longint police_unsettled(int r, longint t);
    longint sum;
    while (pol_debit_cycle[r].size() != 0 && pol_debit_cycle[r][0] <= t - END_SLACK) begin
      void'(pol_debit_cycle[r].pop_front());
      void'(pol_debit_amount[r].pop_front());
    end
    sum = 0;
    foreach (pol_debit_amount[r][k]) sum += pol_debit_amount[r][k];
    return sum;
  endfunction

  // Frames passed on other inputs and not yet debited, whose debit may land before a check
  function automatic longint police_in_flight(int r, int port);
    longint sum;
    sum = 0;
    if (!police_open_on) return 0;
    for (int q = 0; q < 4; q++)
      if (q != port && flight[q].active && flight[q].policed && flight[q].rule == r &&
          flight[q].first_cycle + police_min_frame_cycles <= now + HEADER_SLACK)
        sum += police_frame_wire * ONE_BYTE;
    return sum;
  endfunction

  function automatic bit police_pass(int port, bit [12:0] action, longint t);
    int r;
    longint rate[2];
    longint low;
    longint high;
    bit pass;
    bit sure;
    r = flight[port].rule;
    if (r < 0 || !action[ACT_POLICE]) return 1;
    police_advance(r, t);
    rate[0] = pol_rho[r];
    rate[1] = pol_peak[r];
    pass = pol_level[r][0] > 0 && pol_level[r][1] > 0;
    sure = !pass ? 0 : 1;
    low = 0;
    for (int b = 0; b < 2; b++) begin
      longint bucket_low;
      bucket_low = pol_level[r][b] - REFILL_CYCLES * rate[b] - police_in_flight(r, port);
      high = pol_level[r][b] + pol_slack[r][b] + (REFILL_CYCLES + HEADER_SLACK) * rate[b] +
          police_unsettled(r, t);
      if (pass && bucket_low <= 0) sure = 0;
      if (!pass && high <= 0) sure = 1;
      if (b == 0 || bucket_low < low) low = bucket_low;
    end
    if (sure && police_open_on) begin
      if (pass) police_decided_pass++;
      else police_decided_drop++;
    end
    if (!sure && police_open_on) begin
      police_open_frames++;
      flight[port].police_open = 1;
      pass = 1;
    end else if (!sure) begin
      police_ambiguous++;
      $display("model: policer %0d check at cycle %0d within the refill band (levels %0d %0d)", r,
               t, pol_level[r][0] / ONE_BYTE, pol_level[r][1] / ONE_BYTE);
    end
    if (!pass) begin
      rule_policed[r]++;
      policed_total++;
      return 0;
    end
    pol_pass_cycle[r][port] = t;
    pol_pass_low[r][port] = low;
    flight[port].policed = 1;
    return 1;
  endfunction

  // Egress wire bytes of a frame of stream length L
  function automatic longint wire_bytes(int port, int length);
    longint w;
    int counted;
    counted = length < MIN_FRAME ? MIN_FRAME : length;
    w = longint'(counted) + 24;
    if (!is_ring(port) && flight[port].mask[1:0] != 0) w += 6;
    return w;
  endfunction

  // Byte counter and debit at the end of a frame that left the lookup with an output
  function automatic void cls_end(int port, int length);
    int r;
    longint w;
    r = flight[port].rule;
    if (r < 0 || flight[port].mask == 0) return;
    rule_bytes[r] += length;
    if (!flight[port].policed) return;
    w = wire_bytes(port, length);
    police_advance(r, now);
    pol_level[r][0] -= w * ONE_BYTE;
    pol_level[r][1] -= w * ONE_BYTE;
    pol_debit_cycle[r].push_back(now);
    pol_debit_amount[r].push_back(w * ONE_BYTE);
    passed_cycle[r].push_back(flight[port].header_cycle);
    passed_wire[r].push_back(w);
    if (flight[port].police_open) begin
      pol_slack[r][0] += w * ONE_BYTE;
      pol_slack[r][1] += w * ONE_BYTE;
      pol_open_wire[r].push_back(w);
      eithers[flight[port].either-1].police_length = length;
    end
    // A check on another input just before this end may have seen the debit, which an open
    // check already allows for
    for (int q = 0; q < 4 && !police_open_on; q++) begin
      if (q == port || pol_pass_cycle[r][q] < 0) continue;
      if (now - pol_pass_cycle[r][q] < HEADER_SLACK && pol_pass_low[r][q] - w * ONE_BYTE <= 0) begin
        police_ambiguous++;
        $display("model: policer %0d debit at cycle %0d may precede the check at cycle %0d", r,
                 now, pol_pass_cycle[r][q]);
      end
    end
    flight[port].policed = 0;
  endfunction

  // Level as POL_LEVEL_C or POL_LEVEL_P shows it, and the band around it in whole bytes
  function automatic void police_level(int r, int bucket, longint t, output longint level,
                                       output longint band);
    police_advance(r, t);
    level = pol_level[r][bucket] >>> 16;
    band = ((REFILL_CYCLES + 4) * (bucket == 0 ? pol_rho[r] : pol_peak[r]) +
            police_unsettled(r, t) + pol_slack[r][bucket]) / ONE_BYTE + 2;
  endfunction

  function automatic void rule_commit(int r, bit [127:0] value, bit [127:0] mask,
                                      bit [12:0] action);
    rules[r].value  = value;
    rules[r].mask   = mask;
    rules[r].action = action;
  endfunction

  function automatic void police_open_record(int port);
    either_t record;
    if (flight[port].mask == 0) begin
      police_unresolved++;
      return;
    end
    record.port = port;
    record.new_mask = flight[port].mask;
    record.alt_mask = 0;
    record.new_drop = 0;
    record.alt_drop = 0;
    record.police = 1;
    record.police_rule = flight[port].rule;
    record.police_length = 0;
    eithers.push_back(record);
    flight[port].either = eithers.size();

    // A dropped frame takes no sequence number, so later ones may be one lower
    if (!is_ring(port) && flight[port].mask[1:0] != 0) begin
      if (port == PORT_INTER) proxy_seq_down[flight[port].sa]++;
      else node_seq_down++;
    end
  endfunction

  // Takes RULE_POLICED of rule r, read while no frame is on its way, and narrows the level by the
  // number of open frames it shows dropped. Which of them were dropped stays unknown, so the
  // level moves up by the smallest such sum and the slack keeps the difference to the largest.
  function automatic void police_sync(int r, int unsigned policed_now);
    longint wires[$];
    longint low_sum;
    longint high_sum;
    longint total;
    longint depth[2];
    int dropped;
    int open;
    open = pol_open_wire[r].size();
    dropped = int'(policed_now) - int'(rule_policed[r]) - pol_open_drops[r];
    if (dropped < 0 || dropped > open) begin
      police_sync_errors++;
      $display("model: RULE_POLICED[%0d] reads %0d with %0d drops known and %0d open checks", r,
               policed_now, rule_policed[r] + pol_open_drops[r], open);
      return;
    end
    wires = pol_open_wire[r];
    wires.sort();
    low_sum = 0;
    high_sum = 0;
    total = 0;
    foreach (wires[i]) begin
      total += wires[i];
      if (i < dropped) low_sum += wires[i];
      if (i >= open - dropped) high_sum += wires[i];
    end
    police_advance(r, now);
    depth[0] = pol_sigma[r];
    depth[1] = PEAK_DEPTH * ONE_BYTE;
    for (int b = 0; b < 2; b++) begin
      if (!pol_open_capped[r][b]) begin
        pol_level[r][b] += low_sum * ONE_BYTE;
        if (pol_level[r][b] > depth[b]) pol_level[r][b] = depth[b];
        pol_slack[r][b] -= total * ONE_BYTE;
        if (pol_slack[r][b] < 0) pol_slack[r][b] = 0;
        pol_slack[r][b] += (high_sum - low_sum) * ONE_BYTE;
      end
      pol_open_capped[r][b] = 0;
    end
    pol_open_drops[r] += dropped;
    pol_open_wire[r].delete();
  endfunction

  // The frame of an open check left on none of its outputs, so the policer dropped it
  function automatic void police_open_dropped(int e);
    int r;
    r = eithers[e].police_rule;
    count[16*eithers[e].port+CLS_DROP]++;
    rule_policed[r]++;
    policed_total++;
    rule_bytes[r] -= eithers[e].police_length;
  endfunction

  // Whether a check of rule r at cycle t can be called, and which way. Used by tests that
  // hold a frame back until its policer check is clear of the refill band.
  function automatic bit police_clear(int r, longint t, output bit pass);
    longint level[2];
    longint depth[2];
    longint rate [2];
    longint high;
    bit sure;
    pass = 1;
    if (r < 0 || !rules[r].action[ACT_POLICE]) return 1;
    depth[0] = pol_sigma[r];
    depth[1] = PEAK_DEPTH * ONE_BYTE;
    rate[0]  = pol_rho[r];
    rate[1]  = pol_peak[r];
    for (int b = 0; b < 2; b++) begin
      level[b] = pol_level[r][b];
      if (t > pol_stamp[r] && level[b] < depth[b]) begin
        level[b] += rate[b] * (t - pol_stamp[r]);
        if (level[b] > depth[b]) level[b] = depth[b];
      end
    end
    pass = level[0] > 0 && level[1] > 0;
    sure = pass;
    for (int b = 0; b < 2; b++) begin
      high = level[b] + pol_slack[r][b] + (REFILL_CYCLES + HEADER_SLACK) * rate[b] +
          police_unsettled(r, t);
      if (pass && level[b] - REFILL_CYCLES * rate[b] <= 0) sure = 0;
      if (!pass && high <= 0) sure = 1;
    end
    return sure;
  endfunction

  // HEADER FIELDS AND KEY
  typedef struct {
    bit [47:0] da;
    bit [47:0] sa;
    bit [15:0] etype;
    bit [15:0] tci;
    bit [15:0] path_word;
    bit [15:0] seq;
    bit        vlan;
    bit        has_tag;
  } header_t;

  function automatic header_t parse_header(int port, bytes_t head);
    header_t h;
    int offset;
    h.da = mac_at(head, 0);
    h.sa = mac_at(head, 6);
    h.vlan = 0;
    h.has_tag = 0;
    h.tci = 0;
    h.path_word = 0;
    h.seq = 0;
    offset = 12;
    h.etype = word_at(head, offset);
    if (h.etype == 16'h8100) begin
      h.vlan = 1;
      h.tci = word_at(head, 14);
      offset = 16;
      h.etype = word_at(head, offset);
    end
    if (h.etype == 16'h892F && is_ring(port)) begin
      h.has_tag = 1;
      h.path_word = word_at(head, offset + 2);
      h.seq = word_at(head, offset + 4);
      h.etype = word_at(head, offset + 6);
    end
    return h;
  endfunction

  function automatic bit [127:0] header_key(int port, header_t h);
    return {
      h.da,
      h.sa[39:0],
      h.etype,
      h.tci,
      2'(port),
      h.has_tag,
      h.vlan,
      h.has_tag && h.etype == 16'h88FB,
      h.da[40],
      h.da == 48'hFFFF_FFFF_FFFF,
      h.has_tag & h.path_word[12]
    };
  endfunction

  // Lowest matching rule, -1 for the default action
  function automatic int rule_match(bit [127:0] key);
    for (int r = 0; r < RULES; r++)
      if (rules[r].action[ACT_VALID] && ((key ^ rules[r].value) & rules[r].mask) == 0) return r;
    return -1;
  endfunction

  // Winning rule of a header as bytes 0 to 23 give it, -1 for the default action
  function automatic int rule_of(int port, bytes_t head);
    return rule_match(header_key(port, parse_header(port, head)));
  endfunction

  // QUEUE ADMISSION
  // The egress acts on the first and last words, up to ADMIT_WINDOW cycles after the byte 23 and
  // the tlast that the model sees. A frame is decided after that window against an upper and a
  // lower bound of the pages taken, and one between the two may be admitted or refused. The model
  // does not see frames leave, so only an output held without tready has a lower bound.
  localparam int PAGES = 256;
  localparam int PAGE_BYTES = 64;
  localparam longint ADMIT_WINDOW = 50;
  localparam int HEAD_READ_PAGES = 2;  // pages the head of a held output may have given back
  localparam int ADM_PENDING = 0;
  localparam int ADM_IN = 1;
  localparam int ADM_EITHER = 2;
  localparam int ADM_OUT = 3;

  typedef struct {
    bit     express;
    bit     sure;         // the frame surely goes to this output
    int     reserve;
    int     kept;         // pages kept after the last word, the reservation until then
    longint header_cycle;
    longint end_cycle;    // -1 until the end
    int     state;
  } stored_t;

  bit      admission_on;
  int      admission_unsure;  // admissions at held outputs left to either outcome
  bit      output_held  [4];
  int      quota_express;
  int      quota_normal;
  int      maxf_express;
  stored_t stored_frames[4] [$];
  int      admit_index  [4] [4];  // per input and output, the entry of the frame in flight

  function automatic void admission_reset();
    admission_unsure = 0;
    quota_express = 64;
    quota_normal  = 192;
    maxf_express  = MAX_FRAME;
    for (int o = 0; o < 4; o++) begin
      stored_frames[o].delete();
      output_held[o] = 0;
      for (int p = 0; p < 4; p++) admit_index[p][o] = -1;
    end
  endfunction

  function automatic int frame_pages(int length);
    /*verilator no_inline_task*/
    return (4 + (length + 3) / 4 * 4 + PAGE_BYTES - 1) / PAGE_BYTES;
  endfunction

  function automatic int class_pages(bit express);
    return frame_pages(express ? maxf_express : maxf_normal);
  endfunction

  // Everything has left the output, so its pages are free again
  function automatic void admission_drained(int out_port);
    stored_frames[out_port].delete();
    for (int p = 0; p < 4; p++) admit_index[p][out_port] = -1;
  endfunction

  function automatic void admission_open(int port, longint cycle);
    stored_t entry;
    if (!admission_on) return;
    for (int o = 0; o < 4; o++) begin
      admit_index[port][o] = -1;
      if (!flight[port].mask[o] || flight[port].refused[o]) continue;
      entry.express = flight[port].express;
      entry.sure = flight[port].either == 0;
      entry.reserve = class_pages(entry.express);
      entry.kept = entry.reserve;
      entry.header_cycle = cycle;
      entry.end_cycle = -1;
      entry.state = ADM_PENDING;
      stored_frames[o].push_back(entry);
      admit_index[port][o] = stored_frames[o].size() - 1;
    end
  endfunction

  function automatic bit admission_fits(bit express, int used_class, int used_all, int need);
    int quota;
    quota = express ? quota_express : quota_normal;
    return quota - used_class >= need && PAGES - used_all >= need;
  endfunction

  function automatic void admission_decide(int port, int out_port, longint t);
    int index;
    int need;
    int pages;
    int high_class;
    int high_all;
    int low_class;
    int low_all;
    longint start;
    bit express;
    index = admit_index[port][out_port];
    start = stored_frames[out_port][index].header_cycle;
    express = stored_frames[out_port][index].express;
    need = stored_frames[out_port][index].reserve;
    high_class = 0;
    high_all = 0;
    low_class = 0;
    low_all = 0;
    foreach (stored_frames[out_port][i]) begin
      stored_t other;
      if (i == index) continue;
      other = stored_frames[out_port][i];
      if (other.state == ADM_OUT) continue;

      // Upper bound: its reservation stands unless it ended well before this frame
      pages = other.end_cycle >= 0 && other.end_cycle + ADMIT_WINDOW < start ? other.kept :
          (other.kept > other.reserve ? other.kept : other.reserve);
      high_all += pages;
      if (other.express == express) high_class += pages;

      // Lower bound: surely admitted ahead of this frame and still stored
      if (!output_held[out_port] || other.state != ADM_IN || !other.sure) continue;
      if (other.header_cycle + ADMIT_WINDOW >= start) continue;
      if (other.end_cycle >= 0) pages = other.kept;
      else pages = t >= start + ADMIT_WINDOW ? other.reserve : 1;
      low_all += pages;
      if (other.express == express) low_class += pages;
    end
    if (output_held[out_port]) begin
      low_all -= HEAD_READ_PAGES;
      low_class -= HEAD_READ_PAGES;
    end

    if (admission_fits(express, high_class, high_all, need))
      stored_frames[out_port][index].state = ADM_IN;
    else if (!admission_fits(express, low_class, low_all, need)) begin
      stored_frames[out_port][index].state = ADM_OUT;
      flight[port].refused[out_port] = 1;
    end else begin
      stored_frames[out_port][index].state = ADM_EITHER;
      flight[port].admit_either[out_port] = 1;
      if (output_held[out_port]) admission_unsure++;
    end
  endfunction

  // Called every cycle, and at the end of each frame
  function automatic void admission_tick(longint t);
    if (!admission_on) return;
    for (int p = 0; p < 4; p++)
    for (int o = 0; o < 4; o++) begin
      if (admit_index[p][o] < 0) continue;
      if (stored_frames[o][admit_index[p][o]].state != ADM_PENDING) continue;
      if (t >= stored_frames[o][admit_index[p][o]].header_cycle + ADMIT_WINDOW)
        admission_decide(p, o, t);
    end
  endfunction

  function automatic void admission_settle(int port);
    for (int o = 0; o < 4; o++) begin
      if (admit_index[port][o] < 0) continue;
      if (stored_frames[o][admit_index[port][o]].state == ADM_PENDING)
        admission_decide(port, o, now);
    end
  endfunction

  // The last word gives back what the frame did not use
  function automatic void admission_close(int port, int out_port, int pages);
    int index;
    index = admit_index[port][out_port];
    if (index < 0) return;
    stored_frames[out_port][index].end_cycle = now;
    stored_frames[out_port][index].kept = pages;
    admit_index[port][out_port] = -1;
  endfunction

  // SUPERVISION AND TABLE DETAIL
  typedef struct {
    bit        from_sup;
    bit [1:0]  seen;
    longint    last_seen[2];
    bit [15:0] frames[2];
    bit        redbox_valid;
    bit [47:0] redbox;
  } node_detail_t;

  // A round opens when it may start and closes when it must have started
  typedef struct {
    longint    open_cycle;
    longint    close_cycle;
    longint    settle_cycle;
    bit [47:0] macs[$];      // TLV 23 of each frame, this node first
    bit [15:0] first_seq;    // node sequence number given to the first frame
    bit [ 2:0] net_id;
    bit        delayed;      // held back by MODE.ring_on, so off the interval
    int        host_before;  // host decisions when the round opened
    int        host_after;   // and when it settled
    bit        settled;
    bit        missing;      // not seen on A when it settled
    int        extra;        // proxy frames it may have beyond the model's
  } round_t;

  node_detail_t        node_detail  [bit [47:0]];
  longint              proxy_seen   [bit [47:0]];
  longint              proxy_changed[bit [47:0]][$];  // every learn, confirm and removal
  round_t              rounds       [$];
  bit           [ 7:0] sup_da;

  // RESET
  function automatic void reset_state();
    for (int t = 0; t < 2; t++) begin
      placement[t].slot.delete();
      placement[t].stash.delete();
    end
    history.delete();
    history_unsure.delete();
    history_stamp.delete();
    history_overwrites = 0;
    hist_stash_high = 0;
    hist_slot.delete();
    foreach (hist_stash_used[i]) hist_stash_used[i] = 0;
    foreach (refused_header[o]) begin
      refused_header[o].delete();
      refused_express[o].delete();
    end
    node_known.delete();
    node_stamp.delete();
    proxy_seq_down.delete();
    proxy_seq_up.delete();
    node_seq_down = 0;
    node_seq_up   = 0;
    mode_window   = 0;
    tick_cycles   = 333000;
    hist_forget   = 400;
    node_forget   = 60000;
    maxf_normal   = MAX_FRAME;
    admission_reset();
    proxy_seq.delete();
    proxy_provisional.delete();
    node_seq = 0;
    supervision_reset();
    for (int p = 0; p < 2; p++) pending[p] = '{default: 0};
    for (int p = 0; p < 4; p++) begin
      flight[p] = '{default: 0};
      discard_next[p] = 1;
      refuse_next[p] = 0;
    end
    foreach (count[i]) count[i] = 0;
    foreach (held_error_free[i]) held_error_free[i] = 0;
    own_mac = 0;
    ring_on = 1;
    redbox_on = 1;
    net_id = 0;
    reboot_active = 1;
    dup_race = 0;
    cls_reset();
    resets++;
    foreach (items[i]) if (!items[i].matched) items[i].optional = 1;
  endfunction

  initial begin
    next_group = 1;
    resets = 0;
    history_exact = 0;
    age_ambiguous = 0;
    age_margin = 40;
    police_ambiguous = 0;
    police_open_on = 0;
    police_frame_wire = 0;
    police_decided_pass = 0;
    police_decided_drop = 0;
    police_open_frames = 0;
    police_unresolved = 0;
    police_min_frame_cycles = 0;
    police_sync_errors = 0;
    rule_race_mixed = 0;
    now = 0;
    queue_drops_allowed = 0;
    admission_on = 0;
    latency_marking = 0;
    reset_state();
    resets = 0;
  end

  // FIELD HELPERS
  function automatic bit [47:0] mac_at(bytes_t data, int offset);
    /*verilator no_inline_task*/
    return {
      data[offset], data[offset+1], data[offset+2], data[offset+3], data[offset+4], data[offset+5]
    };
  endfunction

  function automatic bit [15:0] word_at(bytes_t data, int offset);
    /*verilator no_inline_task*/
    return {data[offset], data[offset+1]};
  endfunction

  function automatic bit is_ring(int port);
    /*verilator no_inline_task*/
    return port == PORT_A || port == PORT_B;
  endfunction

  function automatic bit is_proxy(bit [47:0] mac);
    return proxy_seq.exists(mac);
  endfunction

  function automatic string type_name(bit [15:0] etype);
    /*verilator no_inline_task*/
    case (etype)
      16'h0800: return "IPv4";
      16'h86DD: return "IPv6";
      16'h0806: return "ARP";
      16'h88B8: return "GOOSE";
      16'h88BA: return "SV";
      16'h88F7: return "PTP";
      16'h88FB: return "SUP";
      default:  return etype < 16'h0600 ? "802.3" : $sformatf("0x%04h", etype);
    endcase
  endfunction

  function automatic string port_name(int port);
    /*verilator no_inline_task*/
    case (port)
      PORT_A: return "ring";
      PORT_B: return "ring";
      PORT_INTER: return "inter";
      default: return "host";
    endcase
  endfunction

  // Interlink length prediction from the parse window, 0 when unknown
  function automatic int predict_length(bytes_t head, bit vlan, bit [15:0] etype);
    /*verilator no_inline_task*/
    int h;
    int length;
    h = vlan ? 18 : 14;
    case (etype)
      16'h0800: length = h + int'(word_at(head, h + 2));
      16'h86DD: length = h + 40 + int'(word_at(head, h + 4));
      16'h0806: length = h + 28;
      16'h88B8, 16'h88BA, 16'h88F7: length = h + int'(word_at(head, h + 2));
      default: begin
        if (etype < 16'h0600) length = h + int'(etype);
        else return 0;
      end
    endcase
    if (length < MIN_FRAME) length = MIN_FRAME;
    if (length > MAX_FRAME) return 0;
    return length;
  endfunction

  // AGING
  // Stamps are kept in ticks, so the forget point is known only to within one
  // tick. A lookup inside that span is counted and taken as still live. The
  // margin covers the cycles between a byte the testbench sees and the op that
  // acts on it.
  longint age_margin;

  function automatic bit aged_out(longint stamp, int forget, bit note = 1);
    longint age;
    longint span;
    age  = now - stamp;
    span = longint'(forget) * longint'(tick_cycles);
    if (age >= span + age_margin) return 1;
    if (note && age > span - longint'(tick_cycles) - age_margin) begin
      age_ambiguous++;
      $display("model: lookup at cycle %0d of an entry updated at %0d, forget time %0d cycles",
               now, stamp, span);
    end
    return 0;
  endfunction

  function automatic void history_age(bit [47:0] source);
    if (history_unsure.exists(source)) begin
      age_ambiguous++;
      $display("model: source %012h met again after an overwrite that may have taken it",
               source);
    end
    if (history.exists(source) && aged_out(history_stamp[source], hist_forget)) begin
      history.delete(source);
      history_stamp.delete(source);
    end
  endfunction

  function automatic bit node_live(bit [47:0] mac);
    if (!node_known.exists(mac)) return 0;
    if (aged_out(node_stamp[mac], node_forget)) begin
      node_known.delete(mac);
      node_stamp.delete(mac);
      return 0;
    end
    return 1;
  endfunction

  function automatic int node_count();
    bit [47:0] macs[$];
    foreach (node_known[mac]) if (aged_out(node_stamp[mac], node_forget, 0)) macs.push_back(mac);
    foreach (macs[i]) begin
      node_known.delete(macs[i]);
      node_stamp.delete(macs[i]);
    end
    return node_known.size();
  endfunction

  // HASHED TABLES
  function automatic bit table_live(int kind, bit [47:0] mac);
    if (kind == TABLE_PROXY) return proxy_seq.exists(mac);
    return node_known.exists(mac) && !aged_out(node_stamp[mac], node_forget, 0);
  endfunction

  // Drops entries that are gone or past their forget time, then moves stash entries back into
  // free candidates. The design relocates in idle issue slots, which come long before the next
  // insert at the rates the tests use.
  function automatic void table_settle(int kind);
    int row_bits;
    int key;
    bit [47:0] kept[$];
    bit placed;
    row_bits = kind == TABLE_NODE ? NODE_ROW_BITS : PROXY_ROW_BITS;
    foreach (placement[kind].slot[k]) kept.push_back(48'(k));
    foreach (kept[i])
      if (!table_live(kind, placement[kind].slot[int'(kept[i])]))
        placement[kind].slot.delete(int'(kept[i]));
    kept.delete();
    foreach (placement[kind].stash[i]) begin
      if (!table_live(kind, placement[kind].stash[i])) continue;
      placed = 0;
      for (int w = 0; w < crs_table_hash_pkg::WAYS && !placed; w++) begin
        key = 256 * w + crs_table_hash_pkg::table_row(placement[kind].stash[i], w, row_bits);
        if (!placement[kind].slot.exists(key)) begin
          placement[kind].slot[key] = placement[kind].stash[i];
          placed = 1;
        end
      end
      if (!placed) kept.push_back(placement[kind].stash[i]);
    end
    placement[kind].stash = kept;
  endfunction

  // Lowest free candidate way first, then the stash; 0 when both are full
  function automatic bit table_place(int kind, bit [47:0] mac);
    int row_bits;
    int key;
    row_bits = kind == TABLE_NODE ? NODE_ROW_BITS : PROXY_ROW_BITS;
    table_settle(kind);
    foreach (placement[kind].stash[i]) if (placement[kind].stash[i] == mac) return 1;
    for (int w = 0; w < crs_table_hash_pkg::WAYS; w++) begin
      key = 256 * w + crs_table_hash_pkg::table_row(mac, w, row_bits);
      if (placement[kind].slot.exists(key) && placement[kind].slot[key] == mac) return 1;
    end
    for (int w = 0; w < crs_table_hash_pkg::WAYS; w++) begin
      key = 256 * w + crs_table_hash_pkg::table_row(mac, w, row_bits);
      if (!placement[kind].slot.exists(key)) begin
        placement[kind].slot[key] = mac;
        return 1;
      end
    end
    if (placement[kind].stash.size() >= STASH_ENTRIES) return 0;
    placement[kind].stash.push_back(mac);
    return 1;
  endfunction

  function automatic int table_stash_fill(int kind);
    table_settle(kind);
    return placement[kind].stash.size();
  endfunction

  // HISTORY SETS
  // The candidate rows of a source in the four ways make its set. A new source whose set holds
  // four way entries and a full stash, all live, overwrites the oldest of them. Only sources
  // that share all four rows are counted, so a set that other sources enter in some ways may
  // overflow in the design before the model sees it.
  localparam int HIST_ROW_BITS = 8;
  localparam int HIST_SET_ENTRIES = 4 + STASH_ENTRIES;

  bit [31:0] history_rows[bit [47:0]];
  int history_overwrites;
  int hist_stash_high;  // most live stash entries after an exact insert

  function automatic bit [31:0] history_set(bit [47:0] source);
    bit [31:0] rows;
    if (history_rows.exists(source)) return history_rows[source];
    for (int w = 0; w < crs_table_hash_pkg::WAYS; w++)
      rows[8*w+:8] = 8'(crs_table_hash_pkg::table_row(source, w, HIST_ROW_BITS));
    history_rows[source] = rows;
    return rows;
  endfunction

  // EXACT HISTORY PLACEMENT
  // With history_exact set, every entry sits in a way slot or one of the eight stash slots that
  // the whole table shares, as the specification places them. Relocation is taken as settled
  // before each insert, which holds while ops leave the lookup idle between frames.
  bit            history_exact;
  bit     [47:0] hist_slot      [int];  // way * 256 + row
  bit     [47:0] hist_stash     [STASH_ENTRIES];
  bit            hist_stash_used[STASH_ENTRIES];

  function automatic bit hist_live(bit [47:0] mac);
    return history.exists(mac) && !aged_out(history_stamp[mac], hist_forget, 0);
  endfunction

  function automatic int hist_key(bit [47:0] mac, int way);
    return 256 * way + crs_table_hash_pkg::table_row(mac, way, HIST_ROW_BITS);
  endfunction

  function automatic bit hist_slot_free(int key);
    return !hist_slot.exists(key) || !hist_live(hist_slot[key]);
  endfunction

  function automatic void hist_forget_slots(bit [47:0] mac);
    int keys[$];
    foreach (hist_slot[k]) if (hist_slot[k] == mac) keys.push_back(k);
    foreach (keys[i]) hist_slot.delete(keys[i]);
    foreach (hist_stash[i]) if (hist_stash_used[i] && hist_stash[i] == mac) hist_stash_used[i] = 0;
  endfunction

  // Stash entries move to a free candidate, or trade with an older candidate, until none can
  function automatic void hist_exact_settle();
    bit moved;
    bit [47:0] entry;
    int oldest_key;
    int rounds;
    foreach (hist_stash[i])
    if (hist_stash_used[i] && !hist_live(hist_stash[i])) hist_stash_used[i] = 0;
    rounds = 0;
    do begin
      moved = 0;
      rounds++;
      for (int i = 0; i < STASH_ENTRIES && !moved; i++) begin
        if (!hist_stash_used[i]) continue;
        entry = hist_stash[i];
        oldest_key = -1;
        for (int w = 0; w < crs_table_hash_pkg::WAYS && !moved; w++) begin
          if (hist_slot_free(hist_key(entry, w))) begin
            hist_slot[hist_key(entry, w)] = entry;
            hist_stash_used[i] = 0;
            moved = 1;
          end else if (oldest_key < 0 || history_stamp[hist_slot[hist_key(entry, w)]] <
                       history_stamp[hist_slot[oldest_key]])
            oldest_key = hist_key(entry, w);
        end
        if (!moved && history_stamp[hist_slot[oldest_key]] < history_stamp[entry]) begin
          hist_stash[i] = hist_slot[oldest_key];
          hist_slot[oldest_key] = entry;
          moved = 1;
        end
      end
    end while (moved && rounds < 100);
  endfunction

  // A new source takes a free candidate, or the slot of its oldest candidate, which moves to a
  // free stash slot or overwrites the oldest stash entry of the whole table
  function automatic void hist_exact_insert(bit [47:0] source);
    int oldest_key;
    int target;
    bit [47:0] displaced;
    hist_forget_slots(source);
    hist_exact_settle();
    oldest_key = -1;
    for (int w = 0; w < crs_table_hash_pkg::WAYS; w++) begin
      if (hist_slot_free(hist_key(source, w))) begin
        hist_slot[hist_key(source, w)] = source;
        return;
      end
      if (oldest_key < 0 ||
          history_stamp[hist_slot[hist_key(source, w)]] < history_stamp[hist_slot[oldest_key]])
        oldest_key = hist_key(source, w);
    end
    displaced = hist_slot[oldest_key];
    hist_slot[oldest_key] = source;
    target = -1;
    foreach (hist_stash[i]) if (target < 0 && !hist_stash_used[i]) target = i;
    if (target < 0) begin
      target = 0;
      foreach (hist_stash[i])
      if (history_stamp[hist_stash[i]] < history_stamp[hist_stash[target]]) target = i;
      history.delete(hist_stash[target]);
      history_stamp.delete(hist_stash[target]);
      history_overwrites++;
      count[STASH_OVF]++;
    end
    hist_stash[target] = displaced;
    hist_stash_used[target] = 1;
    if (hist_stash_fill() > hist_stash_high) hist_stash_high = hist_stash_fill();
  endfunction

  function automatic int hist_stash_fill();
    int fill;
    fill = 0;
    foreach (hist_stash_used[i]) if (hist_stash_used[i] && hist_live(hist_stash[i])) fill++;
    return fill;
  endfunction

  // Where the model holds an entry: a way slot key, 1024 + a stash slot, or -1
  function automatic int hist_where(bit [47:0] mac);
    if (!hist_live(mac)) return -1;
    foreach (hist_slot[k]) if (hist_slot[k] == mac) return k;
    foreach (hist_stash[i]) if (hist_stash_used[i] && hist_stash[i] == mac) return 1024 + i;
    return -1;
  endfunction

  function automatic void history_make_room(bit [47:0] source);
    bit [31:0] rows;
    bit [47:0] oldest;
    longint first;
    longint second;
    int live;
    if (history_exact) begin
      hist_exact_insert(source);
      return;
    end
    rows = history_set(source);
    live = 0;
    first = 64'h7FFF_FFFF_FFFF_FFFF;
    second = first;
    foreach (history[mac]) begin
      if (mac == source || history_set(mac) != rows) continue;
      if (aged_out(history_stamp[mac], hist_forget, 0)) continue;
      live++;
      if (history_stamp[mac] < first) begin
        second = first;
        first  = history_stamp[mac];
        oldest = mac;
      end else if (history_stamp[mac] < second) second = history_stamp[mac];
    end
    if (live < HIST_SET_ENTRIES) return;

    // Ages are whole ticks, and equal ages leave the choice free. Either of the two may have
    // been overwritten, which matters only if one of them is met again.
    if (second - first < longint'(tick_cycles) + 2 * age_margin) begin
      foreach (history[mac])
      if (mac != source && history_set(mac) == rows && !aged_out(history_stamp[mac], hist_forget, 0)
          && history_stamp[mac] - first < longint'(tick_cycles) + 2 * age_margin)
        history_unsure[mac] = 1;
    end
    history.delete(oldest);
    history_stamp.delete(oldest);
    history_overwrites++;
    count[STASH_OVF]++;
  endfunction

  // HISTORY
  function automatic bit [15:0] distance(bit [15:0] seq, bit [15:0] base);
    /*verilator no_inline_task*/
    return seq - base;
  endfunction

  // Slide or create so that seq becomes bit 63, then set dirs
  function automatic void history_place(bit [47:0] source, bit [15:0] seq, bit [2:0] dirs);
    history_t entry;
    bit [15:0] d;
    bit [15:0] shift;
    history_age(source);
    if (!history.exists(source)) history_make_room(source);
    history_stamp[source] = now;
    if (!history.exists(source)) begin
      entry.base = seq - 16'd63;
      for (int k = 0; k < 3; k++) entry.map[k] = 0;
    end else begin
      entry = history[source];
      d = distance(seq, entry.base);
      if (d >= 16'd32768) begin
        history[source] = entry;
        return;
      end
      if (d >= 16'd64) begin
        shift = d - 16'd63;
        for (int k = 0; k < 3; k++) entry.map[k] = shift >= 16'd64 ? 64'd0 : entry.map[k] >> shift;
        entry.base = entry.base + shift;
      end
    end
    d = distance(seq, entry.base);
    for (int k = 0; k < 3; k++) if (dirs[k]) entry.map[k][d[5:0]] = 1'b1;
    history[source] = entry;
  endfunction

  // A bad end leaves the age alone, while a good end that gives back a refused direction is a
  // commit that writes the entry, so it stamps the age.
  function automatic void history_clear(bit [47:0] source, bit [15:0] seq, bit [2:0] dirs,
                                        bit stamp = 0);
    bit [15:0] d;
    history_age(source);
    if (!history.exists(source)) return;
    d = distance(seq, history[source].base);
    if (d >= 16'd64) return;
    for (int k = 0; k < 3; k++) if (dirs[k]) history[source].map[k][d[5:0]] = 1'b0;
    if (stamp) history_stamp[source] = now;
  endfunction

  // Duplicate test; returns the directions found duplicate, or 3'b111 with behind set
  function automatic bit [2:0] history_test(int port, bit [47:0] source, bit [15:0] seq,
                                            bit [2:0] wanted, longint cycle, output bit behind,
                                            output bit ahead, output bit raced);
    bit [2:0] dup;
    bit [15:0] d;
    int other;
    dup = 0;
    behind = 0;
    ahead = 1;
    raced = 0;
    history_age(source);
    if (history.exists(source)) begin
      d = distance(seq, history[source].base);
      if (d >= 16'd32768) begin
        behind = 1;
        return 3'b111;
      end
      if (d < 16'd64) begin
        ahead = 0;
        for (int k = 0; k < 3; k++) dup[k] = history[source].map[k][d[5:0]];
      end
    end
    other = 1 - port;
    if (pending[other].valid && pending[other].source == source && pending[other].seq == seq) begin
      pending[other].twin_dirs = pending[other].twin_dirs | (pending[other].dirs & wanted);
      dup = dup | pending[other].dirs;
      if (cycle - pending[other].header_cycle < TWIN_RACE_CYCLES) raced = 1;
    end
    return dup & wanted;
  endfunction

  // RECEIVE EVENTS
  function automatic void frame_start(int port, longint cycle);
    flight[port] = '{default: 0};
    flight[port].first_cycle = cycle;
  endfunction

  function automatic void runt(int port);
    if (discard_next[port]) begin
      discard_next[port] = 0;
      count[16*port+RX_TRUNC]++;
      return;
    end
    count[16*port+RX_RUNT]++;
  endfunction

  function automatic void count_drop(int port, int reason);
    if (reason >= 96) count[reason]++;
    else count[16*port+reason]++;
  endfunction

  // DROP REASON ORDER
  // The mode comes ahead of removal by SA in the drop order, so a frame that the fixed rules
  // remove for its SA is still counted MODE_DROP when the mode takes every output its DA gives.
  function automatic bit mode_removes(bit [3:0] outputs);
    bit [3:0] kept;
    kept = outputs;
    if (!ring_on) kept[1:0] = 0;
    if (!redbox_on) kept[PORT_INTER] = 0;
    return outputs != 0 && kept == 0;
  endfunction

  // Own or proxy frame back from the ring, with ring_on set
  function automatic int own_reason(int port, bit has_tag, bit [15:0] path_word, bit [47:0] da,
                                    bit sup, bit [12:0] action);
    bit [2:0] wanted;
    bit [3:0] outputs;
    if (redbox_on) return RX_OWN;
    wanted = 0;
    if (has_tag && da != own_mac && !is_proxy(da)) wanted[DIR_FWD] = 1;
    if (da == own_mac || da[40]) wanted[DIR_HOST] = 1;
    if (!sup && (is_proxy(da) || da[40] || (da != own_mac && !node_live(da)))) wanted[DIR_INTER] = 1;
    if (has_tag && path_word[15:13] != net_id) begin
      wanted[DIR_INTER] = 0;
      wanted[DIR_HOST]  = 0;
    end
    action[ACT_HOST] = 0;
    wanted = cls_directions(port, wanted, action);
    outputs = 0;
    outputs[1-port] = wanted[DIR_FWD];
    outputs[PORT_INTER] = wanted[DIR_INTER];
    outputs[PORT_HOST] = wanted[DIR_HOST];
    return mode_removes(outputs) ? MODE_DROP : RX_OWN;
  endfunction

  function automatic void header(int port, bytes_t head, longint cycle);
    header_both(port, head, cycle);
    admission_open(port, cycle);
  endfunction

  // Header decision on bytes 0 to 23, twice while a MODE write is in flight
  function automatic void header_both(int port, bytes_t head, longint cycle);
    history_t           saved_history      [bit    [47:0]];
    longint             saved_history_stamp[bit    [47:0]];
    bit                 saved_node_known   [bit    [47:0]];
    longint             saved_node_stamp   [bit    [47:0]];
    bit          [15:0] saved_proxy_seq    [bit    [47:0]];
    bit                 saved_provisional  [bit    [47:0]];
    int                 saved_proxy_down   [bit    [47:0]];
    int                 saved_proxy_up     [bit    [47:0]];
    pending_t           saved_pending      [   2];
    placement_t         saved_placement    [   2];
    int unsigned        saved_count        [EV_N];
    bit          [15:0] saved_node_seq;
    int                 saved_next_group;
    bit                 saved_dup_race;
    bit          [ 3:0] saved_refuse;
    flight_t            saved_flight;
    flight_t            alt_flight;
    rule_t              keep_rules         [RULES];
    bit          [12:0] keep_default;
    bit                 alt_drop;
    bit                 new_drop;
    bit                 alt_took;
    bit                 new_took;
    either_t            record;
    longint             alt_signature;

    if (!(mode_window || rule_window) || discard_next[port]) begin
      header_decide(port, head, cycle);
      if (flight[port].police_open) police_open_record(port);
      return;
    end

    saved_history = history;
    saved_history_stamp = history_stamp;
    saved_node_known = node_known;
    saved_node_stamp = node_stamp;
    saved_proxy_seq = proxy_seq;
    saved_provisional = proxy_provisional;
    saved_placement = placement;
    saved_proxy_down = proxy_seq_down;
    saved_proxy_up = proxy_seq_up;
    saved_pending = pending;
    saved_count = count;
    saved_node_seq = node_seq;
    saved_next_group = next_group;
    saved_dup_race = dup_race;
    saved_refuse = refuse_next[port];
    saved_flight = flight[port];
    cls_save();

    // Old mode and old rules, then everything put back
    begin
      bit keep_ring;
      bit keep_redbox;
      keep_ring = ring_on;
      keep_redbox = redbox_on;
      ring_on = mode_window ? alt_ring_on : ring_on;
      redbox_on = mode_window ? alt_redbox_on : redbox_on;
      keep_rules = rules;
      keep_default = default_action;
      if (rule_window) begin
        rules = alt_rules;
        default_action = alt_default_action;
      end
      header_decide(port, head, cycle);
      ring_on = keep_ring;
      redbox_on = keep_redbox;
      rules = keep_rules;
      default_action = keep_default;
    end
    alt_flight = flight[port];
    alt_drop = count[16*port+MODE_DROP] != saved_count[16*port+MODE_DROP];
    alt_signature = count_signature();
    history = saved_history;
    history_stamp = saved_history_stamp;
    node_known = saved_node_known;
    node_stamp = saved_node_stamp;
    proxy_seq = saved_proxy_seq;
    proxy_provisional = saved_provisional;
    placement = saved_placement;
    proxy_seq_down = saved_proxy_down;
    proxy_seq_up = saved_proxy_up;
    pending = saved_pending;
    count = saved_count;
    node_seq = saved_node_seq;
    next_group = saved_next_group;
    dup_race = saved_dup_race;
    refuse_next[port] = saved_refuse;
    flight[port] = saved_flight;
    cls_restore();

    // New mode
    header_decide(port, head, cycle);
    new_drop = count[16*port+MODE_DROP] != saved_count[16*port+MODE_DROP];
    if (!mode_window && count_signature() != alt_signature) rule_race_mixed++;
    if (alt_flight.mask == flight[port].mask && alt_drop == new_drop) return;

    record.port = port;
    record.new_mask = flight[port].mask;
    record.alt_mask = alt_flight.mask;
    record.new_drop = new_drop;
    record.alt_drop = alt_drop;
    eithers.push_back(record);
    flight[port].either = eithers.size();
    flight[port].mask   = flight[port].mask | alt_flight.mask;
    if (new_drop) count[16*port+MODE_DROP]--;

    // A sequence number taken under one mode only widens the later ones
    alt_took = !is_ring(port) && alt_flight.mask[1:0] != 0;
    new_took = !is_ring(port) && record.new_mask[1:0] != 0;
    if (alt_took && !new_took) begin
      flight[port].seq = alt_flight.seq;
      flight[port].seq_down = alt_flight.seq_down;
      flight[port].seq_up = alt_flight.seq_up;
      if (port == PORT_INTER) proxy_seq_up[flight[port].sa]++;
      else node_seq_up++;
    end
    if (new_took && !alt_took) begin
      if (port == PORT_INTER) proxy_seq_down[flight[port].sa]++;
      else node_seq_down++;
    end
  endfunction

  function automatic void header_decide(int port, bytes_t head, longint cycle);
    bit [47:0] da;
    bit [47:0] sa;
    bit [15:0] etype;
    bit [15:0] path_word;
    bit        vlan;
    bit        has_tag;
    bit        mcast;
    bit        sup;
    bit [ 3:0] mask;
    bit [ 2:0] wanted;
    bit [ 2:0] dup;
    bit        behind;
    bit        ahead;
    bit        raced;
    int        reason;
    bit [12:0] action;
    header_t   fields;

    if (discard_next[port]) begin
      flight[port].discard = 1;
      return;
    end

    fields = parse_header(port, head);
    da = fields.da;
    sa = fields.sa;
    mcast = da[40];
    vlan = fields.vlan;
    has_tag = fields.has_tag;
    path_word = fields.path_word;
    etype = fields.etype;
    if (has_tag) flight[port].seq = fields.seq;
    sup = has_tag && etype == 16'h88FB;

    flight[port].active = 1;
    flight[port].header_cycle = cycle;
    flight[port].refused = refuse_next[port];
    refuse_next[port] = 0;
    flight[port].has_tag = has_tag;
    flight[port].vlan = vlan;
    flight[port].da = da;
    flight[port].sa = sa;
    flight[port].etype = etype;
    count[16*port+RX_FRAMES]++;
    mask = 0;
    reason = -1;
    action = classify(port, header_key(port, fields));

    if (is_ring(port)) begin
      if (!has_tag) count[16*port+RX_UNTAGGED]++;
      if (has_tag && path_word[15:13] != net_id) count[16*port+RX_BAD_PATH]++;
      if (!ring_on) reason = MODE_DROP;
      else if (sa == own_mac || (is_proxy(sa) && !(proxy_provisional[sa] && node_live(sa))))
        reason = own_reason(port, has_tag, path_word, da, sup, action);
      else begin
        // Fixed rules as directions
        wanted = 0;
        if (has_tag && da != own_mac && !is_proxy(da)) wanted[DIR_FWD] = 1;
        if (da == own_mac || mcast) wanted[DIR_HOST] = 1;
        if (!sup && (is_proxy(da) || mcast || (da != own_mac && !node_live(da))))
          wanted[DIR_INTER] = 1;
        if (has_tag && path_word[15:13] != net_id) begin
          wanted[DIR_INTER] = 0;
          wanted[DIR_HOST]  = 0;
        end
        wanted = cls_directions(port, wanted, action);
        if (wanted == 0) reason = action[ACT_DROP] ? CLS_DROP : NO_TARGET;
        else begin
          if (!redbox_on) wanted[DIR_INTER] = 0;
          if (wanted == 0) reason = MODE_DROP;
          else if (action[ACT_DROP] || !police_pass(port, action, cycle)) reason = CLS_DROP;
        end
        if (reason < 0 && has_tag && !action[ACT_SKIP_DUP]) begin
          dup = history_test(port, sa, flight[port].seq, wanted, cycle, behind, ahead, raced);
          if (behind) reason = BEHIND;
          else begin
            if (dup[DIR_FWD]) count[16*port+DUP_FWD]++;
            if (dup[DIR_INTER]) count[16*port+DUP_INTER]++;
            if (dup[DIR_HOST]) count[16*port+DUP_HOST]++;
            if (raced) begin
              dup_race = 1;
              if (flight[1-port].race_group == 0) begin
                flight[1-port].race_group = next_group;
                next_group++;
              end
              flight[port].race_group = flight[1-port].race_group;
              flight[port].race_fwd   = dup[DIR_FWD];
            end
            wanted = wanted & ~dup;
            pending[port].valid = 1;
            pending[port].source = sa;
            pending[port].seq = flight[port].seq;
            pending[port].dirs = wanted;
            pending[port].ahead = ahead;
            pending[port].twin_dirs = 0;
            pending[port].header_cycle = cycle;
            // A frame that is a duplicate in every direction writes nothing, so the age stays
            if (!ahead && wanted != 0) history_place(sa, flight[port].seq, wanted);
            if (wanted == 0) reason = -2;
          end
        end
        if (reason == -1) begin
          mask[1-port] = wanted[DIR_FWD];
          mask[PORT_INTER] = wanted[DIR_INTER];
          mask[PORT_HOST] = wanted[DIR_HOST];
        end
        flight[port].learn_node = has_tag && reason != MODE_DROP;
      end
    end else if (port == PORT_INTER) begin
      if (!redbox_on) reason = MODE_DROP;
      else begin
        if (!is_proxy(sa)) begin
          if (proxy_seq.size() >= PROXY_ENTRIES || !table_place(TABLE_PROXY, sa)) begin
            reason = SA_DROP;
            count[PROXY_REFUSED]++;
            if (da != own_mac && !is_proxy(da) && mode_removes((mcast ? 4'b1011 : 4'b0011) & action[7:4]))
              reason = MODE_DROP;
          end else begin
            proxy_seq[sa] = node_seq;
            proxy_seq_down[sa] = node_seq_down;
            proxy_seq_up[sa] = node_seq_up;
            proxy_provisional[sa] = 1;
            flight[port].new_proxy = 1;
            proxy_changed[sa].push_back(now);
          end
        end
        if (reason < 0) proxy_seen[sa] = now;
        if (reason < 0) begin
          if (da == own_mac) mask = 4'b1000;
          else if (is_proxy(da)) reason = LOCAL_DROP;
          else mask = mcast ? 4'b1011 : 4'b0011;
        end
        if (reason < 0) begin
          mask = cls_outputs(port, mask, action);
          if (mask == 0) reason = action[ACT_DROP] ? CLS_DROP : NO_TARGET;
        end
      end
    end else begin
      if (etype == 16'h88FB) mask = 4'b0011;
      else if (is_proxy(da)) mask = 4'b0100;
      else if (!mcast && node_live(da)) mask = 4'b0011;
      else mask = 4'b0111;
      if (sa != own_mac) begin
        reason = mode_removes(mask & action[7:4]) ? MODE_DROP : SA_DROP;
        mask   = 0;
      end else begin
        mask = cls_outputs(port, mask, action);
        if (mask == 0) reason = action[ACT_DROP] ? CLS_DROP : NO_TARGET;
      end
    end

    // Mode and reboot on originated frames
    if (!is_ring(port) && reason == -1) begin
      if (!ring_on) mask[1:0] = 0;
      if (!redbox_on) mask[PORT_INTER] = 0;
      if (mask == 0) reason = MODE_DROP;
      else if (action[ACT_DROP] || !police_pass(port, action, cycle)) reason = CLS_DROP;
      else if (reboot_active) begin
        mask[1:0] = 0;
        if (mask == 0) reason = REBOOT_DROP;
      end
    end

    if (reason >= 0) count_drop(port, reason);
    if (reason != -1) mask = 0;

    // Sequence number for an inserted tag
    if (!is_ring(port) && mask[1:0] != 0) begin
      if (port == PORT_INTER) begin
        flight[port].seq = proxy_seq[sa];
        flight[port].seq_down = proxy_seq_down[sa];
        flight[port].seq_up = proxy_seq_up[sa];
        proxy_seq[sa] = proxy_seq[sa] + 16'd1;
      end else begin
        flight[port].seq = node_seq;
        flight[port].seq_down = node_seq_down;
        flight[port].seq_up = node_seq_up;
        node_seq = node_seq + 16'd1;
      end
    end
    if (port == PORT_INTER) flight[port].predicted = predict_length(head, vlan, etype);
    flight[port].mask = mask;
    if (mask == 0) flight[port].policed = 0;
  endfunction

  // OUTPUT EDITING
  function automatic bytes_t strip_tag(bytes_t data, bit vlan);
    /*verilator no_inline_task*/
    bytes_t result;
    int at;
    at = vlan ? 16 : 12;
    foreach (data[i]) if (i < at || i >= at + 6) result.push_back(data[i]);
    while (result.size() < MIN_FRAME) result.push_back(8'h00);
    return result;
  endfunction

  function automatic bytes_t insert_tag(bytes_t data, bit vlan, int out_port, bit [15:0] seq,
                                        int lsdu_length);
    bytes_t result;
    int at;
    bit [15:0] path_word;
    at = vlan ? 16 : 12;
    path_word = {net_id, out_port == PORT_B, 12'(lsdu_length + 6 - 14 - (vlan ? 4 : 0))};
    foreach (data[i]) begin
      if (i == at) begin
        result.push_back(8'h89);
        result.push_back(8'h2F);
        result.push_back(path_word[15:8]);
        result.push_back(path_word[7:0]);
        result.push_back(seq[15:8]);
        result.push_back(seq[7:0]);
      end
      result.push_back(data[i]);
    end
    return result;
  endfunction

  function automatic void add_item(int out_port, int src_port, bytes_t data, bit error, bit held,
                                   int group);
    item_t item;
    item.out_port = out_port;
    item.src_port = src_port;
    item.data = data;
    item.error = error;
    item.express = flight[src_port].express;
    item.rule = flight[src_port].rule;
    // A conforming express frame is never dropped, so only normal frames may go missing
    item.optional = queue_drops_allowed && !item.express;
    item.group = group;
    item.in_first = flight[src_port].first_cycle;
    item.in_header = flight[src_port].header_cycle;
    item.in_last = now;
    item.path = {port_name(src_port), "_", port_name(out_port)};
    item.kind = type_name(flight[src_port].etype);
    item.held = held;
    item.latency = latency_marking;
    item.matched = 0;
    item.out_first = 0;
    item.epoch = resets;
    item.either = flight[src_port].either;
    item.seq_at = -1;
    item.seq_down = 0;
    item.seq_up = 0;
    if (!is_ring(
            src_port
        ) && out_port < 2 && (flight[src_port].seq_down != 0 || flight[src_port].seq_up != 0)) begin
      item.seq_at   = (flight[src_port].vlan ? 16 : 12) + 4;
      item.seq_down = flight[src_port].seq_down;
      item.seq_up   = flight[src_port].seq_up;
    end
    items.push_back(item);
  endfunction

  // End of frame with the bytes as received (not yet truncated)
  function automatic void eof(int port, bytes_t data, bit bad_fcs);
    int status;
    bytes_t body;
    bytes_t padded;
    bytes_t out;
    bit [2:0] dirs;
    int offset;
    int group;
    bit error;
    bit held;
    bytes_t stored;
    bit over;
    int reserved;
    int first_item;

    if (discard_next[port]) begin
      discard_next[port] = 0;
      count[16*port+RX_TRUNC]++;
      flight[port] = '{default: 0};
      return;
    end
    admission_settle(port);

    // End status, truncation first
    body   = data;
    status = ST_GOOD;
    if (body.size() > MAX_FRAME) begin
      status = ST_TRUNC;
      while (body.size() > MAX_FRAME) void'(body.pop_back());
    end else if (bad_fcs) status = ST_BAD_FCS;
    else if (flight[port].has_tag) begin
      offset = flight[port].vlan ? 18 : 14;
      if ((word_at(body, offset) & 16'h0FFF) != 16'(body.size() - offset)) status = ST_SIZE_ERR;
    end
    case (status)
      ST_TRUNC: count[16*port+RX_TRUNC]++;
      ST_BAD_FCS: count[16*port+RX_BAD_FCS]++;
      ST_SIZE_ERR: count[16*port+RX_SIZE_ERR]++;
      default: ;
    endcase
    error = status != ST_GOOD;

    // History commit or clear
    if (is_ring(port) && pending[port].valid) begin
      dirs = pending[port].dirs;
      if (flight[port].refused[1-port]) dirs[DIR_FWD] = 0;
      if (flight[port].refused[PORT_INTER]) dirs[DIR_INTER] = 0;
      if (flight[port].refused[PORT_HOST]) dirs[DIR_HOST] = 0;
      if (error) begin
        if (!pending[port].ahead)
          history_clear(pending[port].source, pending[port].seq, pending[port].dirs);
        if (pending[port].twin_dirs != 0) count[TWIN_LOSS]++;
      end else begin
        if (pending[port].ahead) history_place(pending[port].source, pending[port].seq, dirs);
        else if (dirs != pending[port].dirs)
          history_clear(pending[port].source, pending[port].seq, pending[port].dirs & ~dirs, 1);

        // Only a refused direction that a twin relied on loses a frame, ahead or in the window
        if ((pending[port].twin_dirs & ~dirs) != 0) count[TWIN_LOSS]++;
      end
      pending[port].valid = 0;
    end

    // Table learning at the end
    if (is_ring(port) && flight[port].learn_node && !error) node_learn(flight[port].sa, port, 0, 0, 0);
    if (is_ring(port) && !error) supervision_op(port, body);
    if (port == PORT_INTER && flight[port].new_proxy) begin
      proxy_changed[flight[port].sa].push_back(now);
      if (error) begin
        proxy_seq.delete(flight[port].sa);
        proxy_provisional.delete(flight[port].sa);
      end else proxy_provisional[flight[port].sa] = 0;
    end

    // A truncated frame is counted and charged with the bytes kept
    if (!flight[port].active) return;
    cls_end(port, body.size());

    // Class maximum
    // An egress ends a frame at the last word of the pages it reserved, one
    // descriptor word and the class maximum in words, rounded up to pages.
    reserved = class_pages(flight[port].express) * PAGE_BYTES - 4;
    stored = body;
    over = 0;
    if (stored.size() > reserved) begin
      over = 1;
      while (stored.size() > reserved) void'(stored.pop_back());
    end

    // Outputs
    group = 0;
    if (flight[port].race_fwd) flight[port].mask[1-port] = 1;
    for (int out_port = 0; out_port < 4; out_port++) begin
      if (!flight[port].mask[out_port]) continue;
      if (flight[port].refused[out_port]) begin
        count[64+8*out_port+(flight[port].express ? DROP_EXPRESS : DROP_NORMAL)]++;
        refused_header[out_port].push_back(flight[port].header_cycle);
        refused_express[out_port].push_back(flight[port].express);
        continue;
      end
      held = port == PORT_HOST ||
             (port == PORT_INTER && out_port < 2 && flight[port].predicted == 0);
      if (held && (error || over)) begin
        count[64+8*out_port+DROP_HELD_ERR]++;
        if (queue_drops_allowed || flight[port].admit_either[out_port])
          held_error_free[out_port]++;
        admission_close(port, out_port, 0);
        continue;
      end
      admission_close(port, out_port, frame_pages(stored.size()));
      first_item = items.size();

      // Twin race: the forward copy may leave from either twin
      group = 0;
      if (is_ring(port) && out_port < 2 && flight[port].race_group != 0)
        group = flight[port].race_group;

      if (is_ring(port) && out_port >= 2) begin
        out = flight[port].has_tag ? strip_tag(stored, flight[port].vlan) : stored;
        add_item(out_port, port, out, error || over, 0, group);
      end else if (is_ring(port) || out_port >= 2) begin
        // Interface, Egress editing: the interlink and host outputs pad to 60 bytes.
        out = stored;
        if (out_port >= 2) while (out.size() < MIN_FRAME) out.push_back(8'h00);
        add_item(out_port, port, out, error || over, held, group);
      end else if (over) begin
        // The queue ended the frame at its reserved pages, so it is never sent again. A prediction
        // that ends before the last kept byte still cuts it as a mismatch, and one that ends there
        // or later leaves the frame unpadded where the queue ended it.
        out = stored;
        if (flight[port].predicted < out.size()) begin
          count[64+8*out_port+PRED_MISMATCH]++;
          while (out.size() > flight[port].predicted) void'(out.pop_back());
        end
        out =
            insert_tag(out, flight[port].vlan, out_port, flight[port].seq, flight[port].predicted);
        add_item(out_port, port, out, 1, 0, 0);
      end else begin
        padded = body;
        while (padded.size() < MIN_FRAME) padded.push_back(8'h00);
        if (held || flight[port].predicted == padded.size()) begin
          out = insert_tag(padded, flight[port].vlan, out_port, flight[port].seq, padded.size());
          add_item(out_port, port, out, error, held, 0);
        end else begin
          count[64+8*out_port+PRED_MISMATCH]++;
          if (padded.size() > flight[port].predicted) begin
            out = padded;
            while (out.size() > flight[port].predicted) void'(out.pop_back());
            out = insert_tag(out, flight[port].vlan, out_port, flight[port].seq,
                             flight[port].predicted);
            add_item(out_port, port, out, 1, 0, 0);
            count[64+8*out_port+TX_FRAMES]++;
            count[64+8*out_port+TX_ERR]++;
            if (!error) begin
              out =
                  insert_tag(padded, flight[port].vlan, out_port, flight[port].seq, padded.size());
              add_item(out_port, port, out, 0, 0, 0);
              items[items.size()-1].latency = 0;
              count[64+8*out_port+TX_FRAMES]++;
            end
            admission_either_items(port, out_port, first_item);
            continue;
          end else begin
            // A frame shorter than its prediction ends at its own last byte (or at 60) and is
            // never padded toward the prediction. Its tag left before the tail and keeps the
            // predicted LSDU size.
            out = insert_tag(padded, flight[port].vlan, out_port, flight[port].seq,
                             flight[port].predicted);
            add_item(out_port, port, out, 1, 0, 0);
            error = 1;
          end
        end
      end
      if (group == 0 && flight[port].either == 0) begin
        count[64+8*out_port+TX_FRAMES]++;
        if (items[items.size()-1].error) count[64+8*out_port+TX_ERR]++;
      end
      admission_either_items(port, out_port, first_item);
      error = status != ST_GOOD;
    end
    flight[port].active = 0;
  endfunction

  // A frame the output may have refused is optional there, and a missing one is counted as
  // that output's drop of its class
  function automatic void admission_either_items(int port, int out_port, int first_item);
    if (!flight[port].admit_either[out_port]) return;
    for (int i = first_item; i < items.size(); i++) items[i].optional = 1;
  endfunction

  // An express frame that an output may have refused did not come out there
  function automatic void express_refused(int out_port, bit error);
    count[64+8*out_port+TX_FRAMES]--;
    if (error) count[64+8*out_port+TX_ERR]--;
    count[64+8*out_port+DROP_EXPRESS]++;
  endfunction

  // Proxy forgotten by aging
  function automatic void forget_proxy(bit [47:0] mac);
    proxy_changed[mac].push_back(now);
    proxy_seq.delete(mac);
    proxy_provisional.delete(mac);
  endfunction

  // Item compare with a tolerance on an inserted sequence number
  function automatic bit item_matches(int index, bytes_t frame, bit error);
    bit [15:0] seen;
    bit [15:0] want;
    int at;
    if (items[index].error != error || items[index].data.size() != frame.size()) return 0;
    at = items[index].seq_at;
    if (at < 0) return items[index].data == frame;
    foreach (frame[k]) if ((k < at || k > at + 1) && frame[k] != items[index].data[k]) return 0;
    seen = {frame[at], frame[at+1]};
    want = {items[index].data[at], items[index].data[at+1]};
    return 16'(seen - want) <= 16'(items[index].seq_up) ||
        16'(want - seen) <= 16'(items[index].seq_down);
  endfunction

  // Counts a group's TX once it is known which copy went out
  function automatic void count_group_tx(int out_port, bit error);
    count[64+8*out_port+TX_FRAMES]++;
    if (error) count[64+8*out_port+TX_ERR]++;
  endfunction

  // SUPERVISION
  function automatic void supervision_reset();
    node_detail.delete();
    proxy_seen.delete();
    proxy_changed.delete();
    rounds.delete();
    sup_da = 0;
  endfunction

  // Node learning from data (counted) or from a supervision op (not counted)
  function automatic void node_learn(bit [47:0] mac, int port, bit from_sup, bit redbox_valid,
                                     bit [47:0] redbox);
    node_detail_t detail;
    if (node_live(mac)) begin
      node_stamp[mac] = now;
      detail = node_detail[mac];
    end else if (node_count() >= NODE_ENTRIES || !table_place(TABLE_NODE, mac)) begin
      count[NODE_REFUSED]++;
      return;
    end else begin
      node_known[mac] = 1;
      node_stamp[mac] = now;
      detail = '{default: 0};
    end
    detail.seen[port] = 1'b1;
    detail.last_seen[port] = now;
    if (from_sup) begin
      detail.from_sup = 1;
      detail.redbox_valid = redbox_valid;
      detail.redbox = redbox_valid ? redbox : 48'd0;
    end else detail.frames[port] = detail.frames[port] + 16'd1;
    node_detail[mac] = detail;
  endfunction

  // Supervision op at a good end of a ring frame
  function automatic void supervision_op(int port, bytes_t body);
    int tlv;
    bit redbox_valid;
    if (!flight[port].has_tag || flight[port].etype != 16'h88FB) return;
    if (!ring_on || flight[port].sa == own_mac) return;
    tlv = (flight[port].vlan ? 24 : 20) + 4;
    if (body.size() < tlv + 16) return;
    if (body[tlv] != 8'd23 || body[tlv+1] != 8'd6) return;
    redbox_valid = body[tlv+8] == 8'd30 && body[tlv+9] == 8'd6;
    count[SUP_RX]++;
    node_learn(mac_at(body, tlv + 2), port, 1, redbox_valid,
               redbox_valid ? mac_at(body, tlv + 10) : 48'd0);
  endfunction

  // A round takes this node's next sequence numbers. Until it settles, host frames
  // decided meanwhile may have taken theirs first, or after more proxy frames.
  function automatic int round_open(longint open_cycle, longint close_cycle, bit with_proxies,
                                    bit delayed);
    round_t round;
    round.open_cycle = open_cycle;
    round.net_id = net_id;
    round.delayed = delayed;
    round.close_cycle = close_cycle;
    round.settle_cycle = 0;
    round.macs.push_back(own_mac);
    if (with_proxies)
      foreach (proxy_seq[mac]) if (!proxy_provisional[mac]) round.macs.push_back(mac);
    round.first_seq = node_seq;
    node_seq = node_seq + 16'(round.macs.size());
    node_seq_down += round.macs.size();
    round.extra = proxy_seq.size();
    node_seq_up += round.extra;
    round.host_before = count[16*PORT_HOST+RX_FRAMES];
    round.host_after = round.host_before;
    round.settled = 0;
    round.missing = 0;
    rounds.push_back(round);
    return rounds.size() - 1;
  endfunction

  // The frames a round really sent on A decide the sequence numbers it took, because
  // proxies that change while its window is open may or may not be in it
  function automatic void round_settle(int index, int sent);
    node_seq_down -= rounds[index].macs.size();
    node_seq_up -= rounds[index].extra;
    node_seq = node_seq + 16'(sent) - 16'(rounds[index].macs.size());
    rounds[index].missing = sent == 0;
    rounds[index].settle_cycle = now;
    rounds[index].host_after = count[16*PORT_HOST+RX_FRAMES];
    rounds[index].settled = 1;
  endfunction

  // Frame as it leaves on a ring port
  // MAC and DA byte are those of the registers when the frame was built
  function automatic bytes_t supervision_frame(int round, int out_port, bit [47:0] node, bit proxy,
                                               bit [15:0] sup_seq, bit [15:0] seq,
                                               bit [47:0] mac, bit [7:0] da_byte);
    bytes_t data;
    bit [15:0] path_word;
    bit [47:0] da;
    da = {40'h01_15_4E_00_01, da_byte};
    path_word = {rounds[round].net_id, out_port == PORT_B, 12'd52};
    for (int i = 5; i >= 0; i--) data.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) data.push_back(mac[8*i+:8]);
    data.push_back(8'h89);
    data.push_back(8'h2F);
    data.push_back(path_word[15:8]);
    data.push_back(path_word[7:0]);
    data.push_back(seq[15:8]);
    data.push_back(seq[7:0]);
    data.push_back(8'h88);
    data.push_back(8'hFB);
    data.push_back(8'h00);
    data.push_back(8'h01);
    data.push_back(sup_seq[15:8]);
    data.push_back(sup_seq[7:0]);
    data.push_back(8'd23);
    data.push_back(8'd6);
    for (int i = 5; i >= 0; i--) data.push_back(node[8*i+:8]);
    if (proxy) begin
      data.push_back(8'd30);
      data.push_back(8'd6);
      for (int i = 5; i >= 0; i--) data.push_back(mac[8*i+:8]);
    end
    data.push_back(8'd0);
    data.push_back(8'd0);
    while (data.size() < MIN_FRAME + 6) data.push_back(8'h00);
    return data;
  endfunction

endmodule
