// Unit testbench of the sequence history table against its own window model.
`include "crs_defs.vh"

module crs_history_tb;

  import crs_rng_pkg::*;

  // The driver and the model update state with blocking assignments on purpose.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SMALL_ROWS = 64;  // small instance where sets fill and keys share rows
  localparam int SMALL_ROW_W = 6;
  localparam int STASH = 8;
  localparam int SMALL_SLOTS = 4 * SMALL_ROWS + STASH;

  localparam int DIRS_AT = `CRS_LK_DIRS_AT;
  localparam int HIST_AT = `CRS_LK_HIST_AT;
  localparam int INIT_LIMIT = 2000;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam logic [15:0] FORGET_NEVER = 16'd30000;
  localparam int TICK_SLOW = 100000;

  localparam int RELOC_RATE = 75;  // percent of free slots given to relocation in *_reloc tests
  localparam int FILL_MAX = STASH;

  localparam logic [2:0] ALL_DIRS = 3'b111;
  localparam logic [2:0] DIR_FWD = 3'b001;
  localparam logic [2:0] DIR_INTER = 3'b010;
  localparam logic [2:0] DIR_HOST = 3'b100;

  // window states of a pending record
  localparam logic [1:0] ST_IN = 2'd0;
  localparam logic [1:0] ST_AHEAD = 2'd1;  // ahead of the window, or no entry yet
  localparam logic [1:0] ST_BEHIND = 2'd2;
  localparam logic [1:0] ST_NONE = 2'd3;  // no direction wanted

  // DUT SIGNALS
  logic                         clk;
  logic                         rst_n;
  logic                         tick;
  logic [                 15:0] cfg_hist_forget;
  logic                         req_valid;
  logic [      `CRS_HOPK_W-1:0] req_kind;
  logic [      `CRS_PORT_W-1:0] req_port;
  logic [                 47:0] req_mac;
  logic [                 15:0] req_seq;
  logic [       `CRS_DIR_W-1:0] req_dirs;

  bit                           use_small;
  logic                         rsp_valid;
  logic [       `CRS_DIR_W-1:0] rsp_dup;
  logic                         rsp_behind;
  logic                         ev_behind;
  logic                         ev_stash_ovf;
  logic                         ev_twin_loss;
  logic [`CRS_STASH_FILL_W-1:0] stash_fill;
  logic                         plain_rsp_valid;
  logic [       `CRS_DIR_W-1:0] plain_rsp_dup;
  logic                         plain_rsp_behind;
  logic                         plain_ev_stash_ovf;
  logic [`CRS_STASH_FILL_W-1:0] plain_stash_fill;

  // HISTORY COPIES
  // Each copy drives nets named after itself, so u_full drives full_rsp_valid and so on.
  `define CRS_HISTORY_COPY(name, rows, row_w, valid) \
  wire                          name``_init_done; \
  wire                          name``_rsp_valid; \
  wire  [       `CRS_DIR_W-1:0] name``_rsp_dup; \
  wire                          name``_rsp_behind; \
  wire                          name``_ev_behind; \
  wire                          name``_ev_stash_ovf; \
  wire                          name``_ev_twin_loss; \
  wire  [`CRS_STASH_FILL_W-1:0] name``_stash_fill; \
  crs_history #( \
      .ROWS (rows), \
      .ROW_W(row_w), \
      .STASH(STASH) \
  ) u_``name ( \
      .clk            (clk), \
      .rst_n          (rst_n), \
      .tick           (tick), \
      .cfg_hist_forget(cfg_hist_forget), \
      .init_done      (name``_init_done), \
      .req_valid      (valid), \
      .req_kind       (req_kind), \
      .req_port       (req_port), \
      .req_mac        (req_mac), \
      .req_seq        (req_seq), \
      .req_dirs       (req_dirs), \
      .req_read       (1'b0), \
      .req_slot       ('0), \
      .rsp_valid      (name``_rsp_valid), \
      .rsp_dup        (name``_rsp_dup), \
      .rsp_behind     (name``_rsp_behind), \
      .ev_behind      (name``_ev_behind), \
      .ev_stash_ovf   (name``_ev_stash_ovf), \
      .ev_twin_loss   (name``_ev_twin_loss), \
      .stash_fill     (name``_stash_fill), \
      .read_valid     (), \
      .read_live      (), \
      .read_mac       (), \
      .read_base      (), \
      .read_age       (), \
      .read_maps      () \
  );

  `CRS_HISTORY_COPY(full, 256, 8, req_valid)
  `CRS_HISTORY_COPY(small, SMALL_ROWS, SMALL_ROW_W, req_valid)

  // Plain copies see every op but never a relocation slot, so they show what the same stimulus
  // does without relocation.
  logic plain_req_valid;

  assign plain_req_valid = req_valid && req_kind != `CRS_HOPK_NONE;

  `CRS_HISTORY_COPY(full_plain, 256, 8, plain_req_valid)
  `CRS_HISTORY_COPY(small_plain, SMALL_ROWS, SMALL_ROW_W, plain_req_valid)
  `undef CRS_HISTORY_COPY

  always_comb begin
    rsp_valid          = use_small ? small_rsp_valid : full_rsp_valid;
    rsp_dup            = use_small ? small_rsp_dup : full_rsp_dup;
    rsp_behind         = use_small ? small_rsp_behind : full_rsp_behind;
    ev_behind          = use_small ? small_ev_behind : full_ev_behind;
    ev_stash_ovf       = use_small ? small_ev_stash_ovf : full_ev_stash_ovf;
    ev_twin_loss       = use_small ? small_ev_twin_loss : full_ev_twin_loss;
    stash_fill         = use_small ? small_stash_fill : full_stash_fill;
    plain_rsp_valid    = use_small ? small_plain_rsp_valid : full_plain_rsp_valid;
    plain_rsp_dup      = use_small ? small_plain_rsp_dup : full_plain_rsp_dup;
    plain_rsp_behind   = use_small ? small_plain_rsp_behind : full_plain_rsp_behind;
    plain_ev_stash_ovf = use_small ? small_plain_ev_stash_ovf : full_plain_ev_stash_ovf;
    plain_stash_fill   = use_small ? small_plain_stash_fill : full_plain_stash_fill;
  end

  `include "crs_unit_control.svh"

  longint ticks;
  string  base_name;  // test name without the _reloc suffix
  bit     trace;

  // WINDOW MODEL
  typedef struct packed {
    logic [15:0]      base;
    logic [2:0][63:0] seen;
    logic [63:0]      stamp;  // tick of the last write
  } entry_t;

  typedef struct packed {
    logic        busy;
    logic [47:0] mac;
    logic [15:0] seq;
    logic [2:0]  wanted;
    logic [2:0]  taken;
    logic [1:0]  state;
    logic        twin;
    logic [2:0]  relied;  // directions a twin was discarded on
  } record_t;

  entry_t model_table[logic [47:0]];
  record_t records[2];
  bit created[logic [47:0]];  // every key the model has given an entry since reset

  function automatic logic [15:0] distance_of(logic [47:0] mac, logic [15:0] seq);
    return seq - model_table[mac].base;
  endfunction

  // An op's time is the tick count it sees in stage 3, and every stamp and age it takes is
  // against that count.
  longint op_at;

  function automatic void touch(logic [47:0] mac);
    model_table[mac].stamp = 64'(op_at);
  endfunction

  function automatic void forget_stale(logic [47:0] mac);
    if (model_table.exists(mac) && 64'(op_at) - model_table[mac].stamp >= 64'(cfg_hist_forget))
      model_table.delete(mac);
  endfunction

  function automatic void set_bits(logic [47:0] mac, logic [15:0] seq, logic [2:0] dirs);
    logic [15:0] distance;
    distance = distance_of(mac, seq);
    for (int k = 0; k < 3; k++) if (dirs[k]) model_table[mac].seen[k][distance[5:0]] = 1'b1;
  endfunction

  function automatic void model_test(int port, logic [47:0] mac, logic [15:0] seq,
                                     logic [2:0] wanted, output logic [2:0] dup,
                                     output logic behind);
    logic    [15:0] distance;
    logic    [ 2:0] from_table;
    logic    [ 2:0] from_record;
    record_t        record;
    record_t        other;

    from_table = 3'b000;
    from_record = 3'b000;
    behind = 1'b0;
    record = '0;
    record.busy = 1'b1;
    record.mac = mac;
    record.seq = seq;
    record.wanted = wanted;
    record.state = ST_AHEAD;

    // table lookup
    forget_stale(mac);
    if (model_table.exists(mac)) begin
      distance = distance_of(mac, seq);
      if (distance < 64) begin
        record.state = ST_IN;
        for (int k = 0; k < 3; k++) from_table[k] = model_table[mac].seen[k][distance[5:0]];
      end else if (distance >= 16'd32768) begin
        record.state = ST_BEHIND;
        behind = 1'b1;
      end
    end

    // other port's pending record
    other = records[1-port];
    if (!behind && other.busy && other.mac == mac && other.seq == seq) begin
      from_record = other.taken;
      if ((other.taken & wanted) != 0) records[1-port].twin = 1'b1;
      records[1-port].relied |= other.taken & wanted;
    end

    if (wanted == 3'b000) begin
      record.state = ST_NONE;
      dup = 3'b000;
    end else if (behind) begin
      dup = wanted;
    end else begin
      dup = (from_table | from_record) & wanted;
      record.taken = wanted & ~dup;
      if (record.state == ST_IN && record.taken != 0) begin
        set_bits(mac, seq, record.taken);
        touch(mac);
      end
    end
    records[port] = record;
  endfunction

  // A good end gives back the refused directions as a bad end would, and a twin discarded on one
  // of them is lost. A bad end clears everything it took, so its refused set does not matter.
  function automatic bit model_end(int port, bit good, logic [2:0] refused = 3'b000);
    record_t        record;
    logic    [15:0] distance;
    logic    [15:0] shift;
    entry_t         entry;
    logic    [ 2:0] given_back;
    bit             lost;

    record = records[port];
    records[port] = '0;
    if (!record.busy) return 0;
    forget_stale(record.mac);
    given_back = good ? refused & record.taken : 3'b000;
    lost = (record.relied & given_back) != 0;
    record.taken = record.taken & ~given_back;

    if (good && given_back != 0 && record.state == ST_IN && model_table.exists(record.mac)) begin
      distance = distance_of(record.mac, record.seq);
      if (distance < 64) begin
        for (int k = 0; k < 3; k++)
        if (given_back[k]) model_table[record.mac].seen[k][distance[5:0]] = 1'b0;
        touch(record.mac);
      end
    end

    if (!good) begin
      if (record.state == ST_IN && model_table.exists(record.mac)) begin
        distance = distance_of(record.mac, record.seq);
        if (distance < 64)
          for (int k = 0; k < 3; k++)
          if (record.taken[k]) model_table[record.mac].seen[k][distance[5:0]] = 1'b0;
      end
      return record.twin;
    end

    // good end of a frame ahead of the window or new
    if (record.state == ST_AHEAD) begin
      if (!model_table.exists(record.mac)) begin
        entry = '0;
        entry.base = record.seq - 16'd63;
        model_table[record.mac] = entry;
        created[record.mac] = 1'b1;
        touch(record.mac);
      end else begin
        distance = distance_of(record.mac, record.seq);
        if (distance >= 16'd32768) return lost;
        if (distance >= 64) begin
          shift = distance - 16'd63;
          entry = model_table[record.mac];
          for (int k = 0; k < 3; k++) entry.seen[k] = shift >= 64 ? 64'd0 : entry.seen[k] >> shift;
          entry.base = entry.base + shift;
          model_table[record.mac] = entry;
          touch(record.mac);
        end
      end
      set_bits(record.mac, record.seq, record.taken);
      if (record.taken != 0) touch(record.mac);
    end
    return lost;
  endfunction

  // DRIVER AND CHECKER
  typedef struct {
    logic [1:0]  kind;
    int          port;
    logic [47:0] mac;
    logic [15:0] seq;
    logic [2:0]  dirs;
    logic [2:0]  refused;  // COMMIT and CLEAR: directions refused at admission
    int          gap;
    longint      at;       // tick count in stage 3
  } op_t;

  typedef struct {
    bit         test;
    logic [2:0] wanted;
    logic [2:0] dup;
    logic       behind;
    op_t        op;
    bit         saved_exists;
    entry_t     saved_entry;
    record_t    saved_records[2];
    int         twin_delta;
    int         behind_min_delta;
    int         behind_max_delta;
    longint     check_at;
    bit         observed;
    logic [2:0] seen_dup;
    logic       seen_behind;
  } expect_t;

  // RELOCATION SLOTS
  // Relocation slots and refusal noise draw from their own generator, so a test with them
  // sees the same ops at the same cycles as the test without.
  int unsigned private_state;
  crs_rng noise_rng = seeded_stream(0);  // idle request fields, drawn every cycle
  int reloc_rate;  // percent of free slots that carry a NONE request
  bit reloc_flood;  // NONE requests go on while the op queue is empty
  bit refuse_noise;  // drive random refused sets on CLEAR
  int refuse_rate;  // percent of commits in random tests with a refused set
  longint last_request;  // any request, NONE included
  longint reloc_slots;
  longint init_cycle;

  function automatic int unsigned private_random();
    private_state ^= private_state << 13;
    private_state ^= private_state >> 17;
    private_state ^= private_state << 5;
    return private_state;
  endfunction

  op_t op_queue[$];
  op_t last_op;  // the op issued last
  int flight_forgets;  // tests that found the entry an op wrote 2 to 4 cycles earlier forgotten
  int flight_kept;  // and those that found it live
  expect_t expects[longint];
  logic [2:0] dirs_at[longint];
  longint last_issue;
  longint ops_issued;
  longint tests_checked;

  // event counts, seen and expected
  int seen_behind;
  int seen_stash_ovf;
  int seen_twin_loss;
  int plain_stash_ovf;
  int fill_high;  // stash_fill high-water marks, with and without relocation
  int plain_fill_high;
  int want_twin_loss;
  int want_behind_min;  // behind tests that wanted a direction
  int want_behind_max;  // every behind test
  int dup_checks;
  bit allow_loss;  // entries may vanish, each against one stash overflow
  int losses_seen;
  bit driving;
  expect_t key_log[logic [47:0]][$];  // ops on a key that a loss may still precede
  longint loss_floor;  // issue cycles before it hold no unmatched overflow

  // Applies one op to the model and returns the answer the design owes.
  function automatic expect_t apply(op_t op);
    expect_t expected;
    expected.test = 0;
    expected.wanted = 3'b000;
    expected.dup = 3'b000;
    expected.behind = 1'b0;
    expected.saved_entry = '0;
    expected.twin_delta = 0;
    expected.behind_min_delta = 0;
    expected.behind_max_delta = 0;
    expected.check_at = 0;
    expected.observed = 0;
    expected.seen_dup = 3'b000;
    expected.seen_behind = 1'b0;
    expected.op = op;
    expected.saved_exists = model_table.exists(op.mac);
    if (expected.saved_exists) expected.saved_entry = model_table[op.mac];
    expected.saved_records = records;
    op_at = op.at;

    if (op.kind == `CRS_HOPK_TEST) begin
      expected.test   = 1;
      expected.wanted = op.dirs;
      model_test(op.port, op.mac, op.seq, op.dirs, expected.dup, expected.behind);
      if (expected.behind) begin
        expected.behind_max_delta = 1;
        if (op.dirs != 0) expected.behind_min_delta = 1;
      end
    end else begin
      expected.twin_delta = int'(model_end(op.port, op.kind == `CRS_HOPK_COMMIT, op.refused));
    end
    want_twin_loss += expected.twin_delta;
    want_behind_min += expected.behind_min_delta;
    want_behind_max += expected.behind_max_delta;
    return expected;
  endfunction

  function automatic void issue(op_t op);
    expect_t expected;
    if (op.kind == `CRS_HOPK_TEST && records[op.port].busy)
      $fatal(1, "testbench issued a second TEST on port %0d", op.port);
    if (op.kind != `CRS_HOPK_TEST && !records[op.port].busy)
      $fatal(1, "testbench ended a frame on idle port %0d", op.port);

    // An output can refuse only a direction the frame took, and a CLEAR must ignore its set.
    if (op.kind == `CRS_HOPK_COMMIT) op.refused = op.refused & records[op.port].taken;
    if (op.kind == `CRS_HOPK_CLEAR && refuse_noise) op.refused = 3'(private_random());
    op.at = op_time();
    if (op.kind == `CRS_HOPK_TEST && last_op.kind == `CRS_HOPK_COMMIT && last_op.mac == op.mac &&
        cycle - last_issue <= 4) begin
      if (op.at - last_op.at >= longint'(cfg_hist_forget)) flight_forgets++;
      else flight_kept++;
    end
    last_op = op;
    expected = apply(op);
    expected.check_at = cycle + longint'(HIST_AT);
    expects[expected.check_at] = expected;
    if (allow_loss) begin
      while (key_log[op.mac].size() != 0 && key_log[op.mac][0].check_at < loss_floor)
      void'(key_log[op.mac].pop_front());
      key_log[op.mac].push_back(expected);
    end
    dirs_at[cycle+longint'(DIRS_AT)] = op.kind == `CRS_HOPK_TEST ? op.dirs : op.refused;

    req_valid = 1'b1;
    req_kind = op.kind;
    req_port = op.port[1:0];
    req_mac = op.mac;
    req_seq = op.seq;
    last_issue = cycle;
    last_request = cycle;
    ops_issued++;
    if (trace) $display("cycle %0d: %s", cycle, op_text(op));
  endfunction

  // A NONE goes only where the next op could not issue in this cycle or the next. With an empty
  // queue it stays close behind the last op, because a test may push after a long wait and
  // expect its op at once.
  function automatic bit reloc_slot_free();
    if (reloc_rate == 0 || cycle - last_request < 2) return 0;
    if (op_queue.size() != 0) begin
      if (cycle + 1 - last_issue >= longint'(op_queue[0].gap)) return 0;
    end else if (!reloc_flood && cycle - last_issue > longint'(HIST_AT) + 5) begin
      return 0;
    end
    return private_random() % 100 < reloc_rate;
  endfunction

  // Stores the design's answer beside the op in the key's log.
  function automatic void observe(logic [47:0] mac, longint check_at);
    foreach (key_log[mac][i]) begin
      if (key_log[mac][i].check_at == check_at) begin
        key_log[mac][i].observed = 1;
        key_log[mac][i].seen_dup = rsp_dup;
        key_log[mac][i].seen_behind = rsp_behind;
      end
    end
  endfunction

  function automatic bit answer_fits(expect_t expected, logic [2:0] dup, logic behind);
    return (expected.dup & expected.wanted) == (dup & expected.wanted) && expected.behind == behind;
  endfunction

  // A lost entry is accepted once per stash overflow seen so far. An entry can only vanish at
  // an overflow, so the loss is placed before each op on the key since the oldest overflow not
  // yet matched to a loss, and the key's ops are replayed from there without the entry. A
  // placement must reproduce every answer the design already gave for the key. Other keys and
  // their records take no part, because a key's window and records depend on its own ops.
  function automatic bit try_loss(longint now, expect_t expected);
    logic    [47:0] mac;
    expect_t        log              [$];
    expect_t        replayed         [$];
    record_t        saved_records    [2];
    bit             saved_exists;
    entry_t         saved_entry;
    int             saved_twin;
    int             saved_behind_min;
    int             saved_behind_max;
    int             checked;
    bit             match;

    if (!allow_loss || losses_seen >= seen_stash_ovf) return 0;
    mac = expected.op.mac;
    log = key_log[mac];
    checked = -1;
    foreach (log[i]) if (log[i].check_at == now) checked = i;
    if (checked < 0) return 0;
    saved_records = records;
    saved_exists  = model_table.exists(mac);
    if (saved_exists) saved_entry = model_table[mac];
    saved_twin = want_twin_loss;
    saved_behind_min = want_behind_min;
    saved_behind_max = want_behind_max;

    for (int start = 0; start <= checked; start++) begin
      if (!log[start].saved_exists || log[start].check_at < loss_floor) continue;
      if (model_table.exists(mac)) model_table.delete(mac);
      for (int p = 0; p < 2; p++) begin
        records[p] = log[start].saved_records[p];
        if (!records[p].busy || records[p].mac != mac) records[p] = '0;
      end
      for (int i = start; i < log.size(); i++) begin
        want_twin_loss -= log[i].twin_delta;
        want_behind_min -= log[i].behind_min_delta;
        want_behind_max -= log[i].behind_max_delta;
      end
      replayed.delete();
      match = 1;
      for (int i = start; i < log.size(); i++) begin
        replayed.push_back(apply(log[i].op));
        replayed[i-start].check_at = log[i].check_at;
        replayed[i-start].observed = log[i].observed;
        replayed[i-start].seen_dup = log[i].seen_dup;
        replayed[i-start].seen_behind = log[i].seen_behind;
        if (i == checked) match &= answer_fits(replayed[i-start], rsp_dup, rsp_behind);
        else if (log[i].observed && log[i].wanted != 0)
          match &= answer_fits(replayed[i-start], log[i].seen_dup, log[i].seen_behind);
      end
      if (match) begin
        for (int i = start; i < log.size(); i++) begin
          key_log[mac][i] = replayed[i-start];
          if (i > checked) expects[log[i].check_at] = replayed[i-start];
        end
        for (int p = 0; p < 2; p++)
        if (!saved_records[p].busy || saved_records[p].mac != mac) records[p] = saved_records[p];
        losses_seen++;
        if (trace) $display("cycle %0d: entry %012h lost before op %0d", now, mac, start);
        return 1;
      end
      want_twin_loss  = saved_twin;
      want_behind_min = saved_behind_min;
      want_behind_max = saved_behind_max;
    end

    records = saved_records;
    if (saved_exists) model_table[mac] = saved_entry;
    else if (model_table.exists(mac)) model_table.delete(mac);
    return 0;
  endfunction

  function automatic string op_text(op_t op);
    string kind_name;
    case (op.kind)
      `CRS_HOPK_TEST:   kind_name = "TEST";
      `CRS_HOPK_COMMIT: kind_name = "COMMIT";
      default:          kind_name = "CLEAR";
    endcase
    return $sformatf(
        "%s port %0d mac %012h seq %0d dirs %03b", kind_name, op.port, op.mac, op.seq, op.dirs
    );
  endfunction

  always @(negedge clk) begin
    expect_t expected;
    step_tick();
    if (rst_n && driving) begin

      // events
      if (ev_behind) seen_behind++;
      if (ev_stash_ovf) seen_stash_ovf++;
      if (trace && ev_stash_ovf) $display("cycle %0d: stash overflow", cycle);
      if (ev_twin_loss) seen_twin_loss++;
      if (plain_ev_stash_ovf) plain_stash_ovf++;
      if (int'(stash_fill) > fill_high) fill_high = int'(stash_fill);
      if (int'(plain_stash_fill) > plain_fill_high) plain_fill_high = int'(plain_stash_fill);
      if (losses_seen == seen_stash_ovf) loss_floor = cycle - 16;

      // response check
      if (expects.exists(cycle)) begin
        expected = expects[cycle];
        expects.delete(cycle);
        if (expected.test) begin
          tests_checked++;
          if (trace)
            $display(
                "cycle %0d: rsp dup %03b behind %0b, model dup %03b behind %0b",
                cycle,
                rsp_dup,
                rsp_behind,
                expected.dup,
                expected.behind
            );
          if (!rsp_valid) fail({"no rsp_valid for ", op_text(expected.op)});
          if (expected.wanted != 0 &&
              ((rsp_dup & expected.wanted) != (expected.dup & expected.wanted) ||
               rsp_behind != expected.behind)) begin
            if (!try_loss(cycle, expected))
              fail($sformatf(
                   "%s: expected dup %03b behind %0b, seen dup %03b behind %0b",
                   op_text(
                       expected.op
                   ),
                   expected.dup & expected.wanted,
                   expected.behind,
                   rsp_dup & expected.wanted,
                   rsp_behind
                   ));
          end
          if (!allow_loss && expected.wanted != 0 &&
              ((plain_rsp_dup & expected.wanted) != (expected.dup & expected.wanted) ||
               plain_rsp_behind != expected.behind))
            fail($sformatf(
                 "copy without relocation, %s: expected dup %03b behind %0b, seen dup %03b behind %0b",
                 op_text(
                     expected.op
                 ),
                 expected.dup & expected.wanted,
                 expected.behind,
                 plain_rsp_dup & expected.wanted,
                 plain_rsp_behind
                 ));
          if (expected.wanted != 0) dup_checks++;
          if (allow_loss) observe(expected.op.mac, cycle);
        end
      end else if (rsp_valid) begin
        fail("rsp_valid without a TEST five cycles before");
      end
      if (plain_rsp_valid != rsp_valid) fail("rsp_valid differs between the copies");

      // directions for the op four cycles back, noise otherwise
      if (dirs_at.exists(cycle)) begin
        req_dirs = dirs_at[cycle];
        dirs_at.delete(cycle);
      end else begin
        req_dirs = 3'(noise_rng.next());
      end

      // next op, or noise on the idle request fields
      // Under a flood of NONE requests an op waits for the slot after the last of them.
      if (op_queue.size() != 0 && cycle - last_issue >= longint'(op_queue[0].gap) &&
          !(reloc_flood && cycle - last_request < 2)) begin
        if (cycle - last_request < 2) fail("testbench put a request in the slot after a NONE");
        issue(op_queue.pop_front());
      end else begin
        req_valid = 1'b0;
        req_kind  = 2'(noise_rng.next());
        req_port  = 2'(noise_rng.next());
        req_mac   = 48'({noise_rng.next(), noise_rng.next()});
        req_seq   = 16'(noise_rng.next());
        if (reloc_slot_free()) begin
          req_valid = 1'b1;
          req_kind = `CRS_HOPK_NONE;
          last_request = cycle;
          reloc_slots++;
        end
      end
    end else begin
      req_valid = 1'b0;
      req_dirs  = 3'b000;
    end
  end

  always @(negedge clk) begin
    if (rst_n && driving && !(full_init_done && small_init_done && full_plain_init_done &&
                              small_plain_init_done))
      fail("init_done fell after the init walk");
  end

  // STASH FILL
  // stash_fill lags the stash by a cycle, so an overflow pulse may find it full then or a
  // cycle later. Whatever the model knows of the entry count bounds it at quiet points.
  bit [3:0] full_pending;

  task automatic check_fill(int index, string name, int fill, logic overflow);
    if (fill > FILL_MAX) fail($sformatf("%s stash_fill %0d above %0d", name, fill, FILL_MAX));
    if (full_pending[index] && fill != FILL_MAX)
      fail($sformatf("%s stash_fill %0d in the cycle after a stash overflow", name, fill));
    full_pending[index] = overflow && fill != FILL_MAX;
    if (cycle - init_cycle <= 2 && fill != 0)
      fail($sformatf("%s stash_fill %0d right after the init walk", name, fill));
    if (created.size() <= `CRS_WAYS && fill != 0)
      fail($sformatf("%s stash_fill %0d with only %0d keys since reset", name, fill, created.size()
           ));
    if (fill > created.size())
      fail($sformatf("%s stash_fill %0d above the %0d keys since reset", name, fill, created.size()
           ));
  endtask

  task automatic check_fill_count(string name, int fill, int overflows, int rows);
    int live;
    int spill;
    live  = created.size() - overflows;  // at least this many entries are held
    spill = live - `CRS_WAYS * rows;
    if (spill > FILL_MAX)
      fail($sformatf(
           "%s holds %0d keys in %0d slots and a stash of %0d after %0d overflows",
           name,
           live,
           `CRS_WAYS * rows,
           FILL_MAX,
           overflows
           ));
    if (spill > 0 && fill < spill)
      fail($sformatf(
           "%s stash_fill %0d with at least %0d keys past the %0d slots",
           name,
           fill,
           spill,
           `CRS_WAYS * rows
           ));
  endtask

  always @(negedge clk) begin
    if (!rst_n || !driving) begin
      full_pending = '0;
    end else begin
      check_fill(0, "full", int'(full_stash_fill), full_ev_stash_ovf);
      check_fill(1, "small", int'(small_stash_fill), small_ev_stash_ovf);
      check_fill(2, "full plain", int'(full_plain_stash_fill), full_plain_ev_stash_ovf);
      check_fill(3, "small plain", int'(small_plain_stash_fill), small_plain_ev_stash_ovf);
      if (cfg_hist_forget == FORGET_NEVER && op_queue.size() == 0 &&
          cycle - last_request >= longint'(HIST_AT) + 4) begin
        check_fill_count(use_small ? "small" : "full", int'(stash_fill), seen_stash_ovf,
                         use_small ? SMALL_ROWS : 256);
        check_fill_count(use_small ? "small plain" : "full plain", int'(plain_stash_fill),
                         plain_stash_ovf, use_small ? SMALL_ROWS : 256);
      end
    end
  end

  // TICK
  // The driver steps the tick before it issues, so an op issued at a negedge sees the tick
  // driven there and the ticks of the next two negedges.
  int tick_period;
  int tick_count;

  task automatic step_tick();
    tick = 1'b0;
    if (!rst_n) begin
      tick_count = 0;
    end else if (++tick_count >= tick_period) begin
      tick_count = 0;
      tick = 1'b1;
      ticks++;
    end
  endtask

  function automatic longint op_time();
    longint at;
    int count;
    at = ticks;
    count = tick_count;
    for (int k = 0; k < 2; k++) begin
      if (++count >= tick_period) begin
        count = 0;
        at++;
      end
    end
    return at;
  endfunction

  // TEST STEPS
  typedef struct {
    logic [47:0] mac;
    logic [15:0] seq;
    logic [2:0]  dirs;
    bit          good;
    int          due;
  } copy_t;

  task automatic push(logic [1:0] kind, int port, logic [47:0] mac, logic [15:0] seq,
                      logic [2:0] dirs, int gap = 2, logic [2:0] refused = 3'b000);
    op_t op;
    op.kind = kind;
    op.port = port;
    op.mac = mac;
    op.seq = seq;
    op.dirs = dirs;
    op.refused = refused;
    op.gap = gap < 2 ? 2 : gap;
    op_queue.push_back(op);
  endtask

  task automatic test_op(int port, logic [47:0] mac, logic [15:0] seq, logic [2:0] dirs,
                         int gap = 2);
    push(`CRS_HOPK_TEST, port, mac, seq, dirs, gap);
  endtask

  task automatic end_op(int port, logic [47:0] mac, logic [15:0] seq, bit good, int gap = 2,
                        logic [2:0] refused = 3'b000);
    push(good ? `CRS_HOPK_COMMIT : `CRS_HOPK_CLEAR, port, mac, seq, 3'b000, gap, refused);
  endtask

  task automatic frame(int port, logic [47:0] mac, logic [15:0] seq, logic [2:0] dirs, bit good = 1,
                       int gap = 2);
    test_op(port, mac, seq, dirs, gap);
    end_op(port, mac, seq, good, gap);
  endtask

  // A probe reads the window without changing it: a bad end after the test clears its own bits.
  task automatic probe(int port, logic [47:0] mac, logic [15:0] seq, logic [2:0] dirs, int gap = 2);
    frame(port, mac, seq, dirs, 0, gap);
  endtask

  task automatic drain();
    while (op_queue.size() != 0 || cycle - last_issue < longint'(HIST_AT) + 8) @(negedge clk);
  endtask

  function automatic logic [47:0] random_mac();
    logic [47:0] mac;
    mac = 48'({$urandom, $urandom});
    mac[40] = 1'b0;  // unicast
    return mac;
  endfunction

  function automatic logic [2:0] random_dirs();
    return 3'($urandom_range(1, 7));
  endfunction

  // Expected duplicates of a probe are known to the model. The check asks for a specific answer
  // on top, so that the model and the design cannot agree on a wrong window by accident.
  task automatic expect_dup(int port, logic [47:0] mac, logic [15:0] seq, logic [2:0] dirs,
                            logic [2:0] want_dup, logic want_behind);
    logic    [2:0] dup;
    logic          behind;
    record_t       saved       [2];
    entry_t        saved_entry;
    bit            existed;
    drain();
    saved   = records;
    existed = model_table.exists(mac);
    if (existed) saved_entry = model_table[mac];
    op_at = op_time();
    model_test(port, mac, seq, dirs, dup, behind);
    records = saved;
    if (existed) model_table[mac] = saved_entry;
    if ((dup & dirs) != (want_dup & dirs) || behind != want_behind)
      $fatal(
          1,
          "model disagrees with the directed expectation for %012h seq %0d: dup %03b behind %0b",
          mac,
          seq,
          dup,
          behind
      );
    probe(port, mac, seq, dirs);
    drain();
  endtask

  // TESTS
  task automatic test_twin_same();
    logic [47:0] mac;
    logic [15:0] seq;
    logic [ 2:0] dirs;
    for (int source = 0; source < 16; source++) begin
      mac = random_mac();
      seq = 16'($urandom);
      for (int n = 0; n < 40; n++) begin
        dirs = random_dirs();
        case (n % 5)
          0: begin  // same cycle: headers in adjacent slots, ends later
            test_op(0, mac, seq, dirs);
            test_op(1, mac, seq, dirs);
            end_op(0, mac, seq, 1);
            end_op(1, mac, seq, 1);
          end
          1: begin  // B first, ends in reverse order
            test_op(1, mac, seq, dirs);
            test_op(0, mac, seq, dirs);
            end_op(0, mac, seq, 1);
            end_op(1, mac, seq, 1);
          end
          2: begin  // end of the first between the two headers
            test_op(0, mac, seq, dirs);
            end_op(0, mac, seq, 1);
            test_op(1, mac, seq, dirs);
            end_op(1, mac, seq, 1);
          end
          3: begin  // one slot apart with a different direction set
            test_op(1, mac, seq, dirs);
            test_op(0, mac, seq, random_dirs(), 4);
            end_op(1, mac, seq, 1);
            end_op(0, mac, seq, 1);
          end
          default: begin  // copies of two frames cross
            test_op(0, mac, seq, dirs);
            test_op(1, mac, seq + 16'd1, dirs);
            end_op(0, mac, seq, 1);
            end_op(1, mac, seq + 16'd1, 1);
            test_op(0, mac, seq + 16'd1, dirs);
            test_op(1, mac, seq, dirs);
            end_op(0, mac, seq + 16'd1, 1);
            end_op(1, mac, seq, 1);
            seq = seq + 16'd1;
          end
        endcase
        seq = seq + 16'd1;
      end
    end
    drain();
    mac = random_mac();
    frame(0, mac, 16'd500, ALL_DIRS);
    expect_dup(1, mac, 16'd500, ALL_DIRS, ALL_DIRS, 0);
    test_op(0, mac, 16'd501, DIR_FWD);
    test_op(1, mac, 16'd501, ALL_DIRS);
    end_op(0, mac, 16'd501, 1);
    end_op(1, mac, 16'd501, 1);
    expect_dup(0, mac, 16'd501, ALL_DIRS, ALL_DIRS, 0);
  endtask

  task automatic test_twin_pending();
    logic [47:0] mac;
    mac = random_mac();

    // new source, first copy bad after the twin relied on it
    test_op(0, mac, 16'd100, ALL_DIRS);
    test_op(1, mac, 16'd100, ALL_DIRS);
    end_op(0, mac, 16'd100, 0);
    end_op(1, mac, 16'd100, 1);
    drain();
    if (want_twin_loss != 1) fail("model did not count the twin loss");

    // The twin's good end still creates the window, but with no bit: the frame is lost.
    expect_dup(0, mac, 16'd100, ALL_DIRS, 3'b000, 0);

    // in the window, first copy bad before the twin arrives: the twin takes every direction
    frame(0, mac, 16'd95, ALL_DIRS, 0);
    expect_dup(1, mac, 16'd95, ALL_DIRS, 3'b000, 0);
    frame(1, mac, 16'd95, ALL_DIRS);
    expect_dup(0, mac, 16'd95, ALL_DIRS, ALL_DIRS, 0);

    // in the window, twin relies on the pending bits, then the first copy ends bad
    test_op(1, mac, 16'd96, DIR_FWD | DIR_INTER);
    test_op(0, mac, 16'd96, ALL_DIRS);
    end_op(1, mac, 16'd96, 0);
    end_op(0, mac, 16'd96, 1);
    expect_dup(1, mac, 16'd96, ALL_DIRS, DIR_HOST, 0);

    // twin wants only a direction the first copy did not take: nothing relied on it
    test_op(0, mac, 16'd97, DIR_FWD);
    test_op(1, mac, 16'd97, DIR_HOST);
    end_op(0, mac, 16'd97, 0);
    end_op(1, mac, 16'd97, 1);
    expect_dup(0, mac, 16'd97, ALL_DIRS, DIR_HOST, 0);

    // ahead of the window, bad end with the twin after it: no trace, no loss
    frame(0, mac, 16'd400, ALL_DIRS, 0);
    expect_dup(1, mac, 16'd400, ALL_DIRS, 3'b000, 0);
    expect_dup(1, mac, 16'd95, ALL_DIRS, ALL_DIRS, 0);

    // ahead, bad end after the twin relied on it
    test_op(1, mac, 16'd401, ALL_DIRS);
    test_op(0, mac, 16'd401, ALL_DIRS, 4);
    end_op(1, mac, 16'd401, 0);
    end_op(0, mac, 16'd401, 1);
    drain();
    expect_dup(0, mac, 16'd401, ALL_DIRS, 3'b000, 0);
    expect_dup(0, mac, 16'd338, ALL_DIRS, 3'b000, 0);
    expect_dup(0, mac, 16'd337, ALL_DIRS, ALL_DIRS, 1);
    if (want_twin_loss != 3) fail($sformatf("model counted %0d twin losses", want_twin_loss));

    // end right behind the header, twin right behind the end
    for (int n = 0; n < 20; n++) begin
      test_op(0, mac, 16'd402 + 16'(n), ALL_DIRS);
      end_op(0, mac, 16'd402 + 16'(n), n % 3 != 0);
      test_op(1, mac, 16'd402 + 16'(n), ALL_DIRS);
      end_op(1, mac, 16'd402 + 16'(n), 1);
    end
  endtask

  task automatic test_wrap_slide();
    logic [47:0] mac;
    mac = random_mac();
    frame(0, mac, 16'hFFF0, ALL_DIRS);  // window FFB1 to FFF0
    frame(0, mac, 16'hFFC0, DIR_FWD);
    frame(0, mac, 16'h0010, ALL_DIRS);  // slides by 32 across the wrap, window FFD1 to 0010
    expect_dup(1, mac, 16'hFFF0, ALL_DIRS, ALL_DIRS, 0);
    expect_dup(1, mac, 16'hFFD1, ALL_DIRS, 3'b000, 0);
    expect_dup(1, mac, 16'hFFC0, ALL_DIRS, ALL_DIRS, 1);
    expect_dup(1, mac, 16'h0000, DIR_INTER, 3'b000, 0);
    expect_dup(1, mac, 16'h0010, ALL_DIRS, ALL_DIRS, 0);
    frame(1, mac, 16'hFFFF, DIR_HOST);
    expect_dup(0, mac, 16'hFFFF, ALL_DIRS, DIR_HOST, 0);

    // base exactly at FFFF and at 0000
    frame(0, mac, 16'h003E, ALL_DIRS);
    expect_dup(0, mac, 16'hFFFF, ALL_DIRS, DIR_HOST, 0);
    expect_dup(0, mac, 16'hFFFE, ALL_DIRS, ALL_DIRS, 1);
    frame(0, mac, 16'h003F, ALL_DIRS);
    expect_dup(1, mac, 16'hFFFF, ALL_DIRS, ALL_DIRS, 1);
    expect_dup(1, mac, 16'h0000, ALL_DIRS, 3'b000, 0);

    // long jumps clear the bitmaps, the last one across the wrap
    frame(1, mac, 16'h7FF0, ALL_DIRS);
    expect_dup(0, mac, 16'h7FEF, ALL_DIRS, 3'b000, 0);
    expect_dup(0, mac, 16'h0020, DIR_FWD, ALL_DIRS, 1);
    frame(1, mac, 16'hC000, ALL_DIRS);
    frame(0, mac, 16'h3000, DIR_INTER);
    expect_dup(1, mac, 16'h3000, ALL_DIRS, DIR_INTER, 0);
    expect_dup(1, mac, 16'h2FFF, ALL_DIRS, 3'b000, 0);
    expect_dup(1, mac, 16'hC000, ALL_DIRS, ALL_DIRS, 1);
  endtask

  task automatic test_slide();
    logic [47:0] mac;
    logic [15:0] top;
    int          shifts[6];
    shifts = '{1, 63, 64, 65, 200, 32767};
    foreach (shifts[i]) begin
      mac = random_mac();
      top = 16'($urandom);

      // fill the window with a pattern of directions
      for (int n = 0; n < 64; n++) begin
        if (n % 3 == 0) frame(n % 2, mac, top - 16'(63 - n), 3'(1 + n % 7));
      end
      frame(0, mac, top, ALL_DIRS);
      drain();

      // slide by the shift and compare every position of the old and new window
      frame(1, mac, top + 16'(shifts[i]), DIR_FWD);
      drain();
      for (int n = 0; n < 64; n++) probe(n % 2, mac, top + 16'(shifts[i]) - 16'(n), ALL_DIRS);
      for (int n = 0; n < 4; n++)
      probe(n % 2, mac, top + 16'(shifts[i]) + 16'(1 + n * 20), ALL_DIRS);
      drain();
    end
  endtask

  task automatic test_behind();
    logic [47:0] mac;
    logic [15:0] top;
    for (int round = 0; round < 4; round++) begin
      mac = random_mac();
      top = round == 0 ? 16'd63 : 16'($urandom);
      frame(0, mac, top, ALL_DIRS);  // base is top - 63
      expect_dup(1, mac, top - 16'd63, ALL_DIRS, 3'b000, 0);
      expect_dup(1, mac, top - 16'd64, ALL_DIRS, ALL_DIRS, 1);
      expect_dup(1, mac, top - 16'd63 + 16'd32768, ALL_DIRS, ALL_DIRS, 1);
      expect_dup(1, mac, top - 16'd63 + 16'd32767, DIR_FWD, 3'b000, 0);
      expect_dup(0, mac, top - 16'd63 + 16'd32769, DIR_HOST, ALL_DIRS, 1);
      expect_dup(0, mac, top + 16'd64, DIR_INTER, 3'b000, 0);

      // a good end ahead by 32767 moves the window, the old top is then behind
      frame(1, mac, top - 16'd63 + 16'd32767, DIR_FWD);
      expect_dup(0, mac, top, ALL_DIRS, ALL_DIRS, 1);
      expect_dup(0, mac, top - 16'd63 + 16'd32767, ALL_DIRS, DIR_FWD, 0);

      // behind tests with and without wanted directions
      test_op(0, mac, top, 3'b000);
      test_op(1, mac, top, DIR_FWD);
      end_op(0, mac, top, 1);
      end_op(1, mac, top, 1);
    end
  endtask

  task automatic test_dirs_only();
    logic [47:0] mac;
    mac = random_mac();
    frame(0, mac, 16'd1000, DIR_FWD);
    expect_dup(1, mac, 16'd1000, DIR_INTER, 3'b000, 0);
    expect_dup(1, mac, 16'd1000, DIR_HOST, 3'b000, 0);
    expect_dup(1, mac, 16'd1000, DIR_FWD, DIR_FWD, 0);
    frame(1, mac, 16'd1000, DIR_INTER | DIR_HOST);
    expect_dup(0, mac, 16'd1000, ALL_DIRS, ALL_DIRS, 0);

    // a frame that wants nothing leaves no trace, in the window and far ahead
    frame(0, mac, 16'd1001, 3'b000);
    expect_dup(1, mac, 16'd1001, ALL_DIRS, 3'b000, 0);
    frame(0, mac, 16'd5000, 3'b000);
    expect_dup(1, mac, 16'd1002, ALL_DIRS, 3'b000, 0);
    expect_dup(1, mac, 16'd1000, ALL_DIRS, ALL_DIRS, 0);

    // a new source that wants nothing is not created
    mac = random_mac();
    frame(0, mac, 16'd7000, 3'b000);
    frame(1, mac, 16'd7500, 3'b000);
    expect_dup(0, mac, 16'd7000, ALL_DIRS, 3'b000, 0);
    frame(0, mac, 16'd7000, ALL_DIRS);
    expect_dup(1, mac, 16'd6990, ALL_DIRS, 3'b000, 0);

    // every subset, each direction on its own sequence
    mac = random_mac();
    for (int dirs = 1; dirs < 8; dirs++) frame(dirs % 2, mac, 16'(2000 + dirs), 3'(dirs));
    for (int dirs = 1; dirs < 8; dirs++)
      expect_dup(0, mac, 16'(2000 + dirs), ALL_DIRS, 3'(dirs), 0);
  endtask

  task automatic test_two_keys();
    logic [47:0] macs   [4];
    logic [15:0] seqs   [4];
    int          first;
    int          second;
    use_small = 1;

    // Four live keys always fit in their candidates, so nothing may be lost. The hashes are the
    // design's own, and 64 rows make shared rows between keys likely on every seed.
    for (int round = 0; round < 60; round++) begin
      foreach (macs[i]) begin
        macs[i] = random_mac();
        seqs[i] = 16'($urandom);
      end
      for (int n = 0; n < 30; n++) begin
        first  = $urandom_range(0, 3);
        second = (first + $urandom_range(1, 3)) % 4;
        test_op(0, macs[first], seqs[first], random_dirs());
        test_op(1, macs[second], seqs[second], random_dirs());
        end_op(0, macs[first], seqs[first], $urandom_range(0, 4) != 0);
        test_op(0, macs[second], seqs[second], random_dirs(), 2);
        end_op(1, macs[second], seqs[second], $urandom_range(0, 4) != 0);
        end_op(0, macs[second], seqs[second], 1);
        seqs[first] = seqs[first] + 16'($urandom_range(1, 3));
        seqs[second] = seqs[second] +
            ($urandom_range(0, 5) == 0 ? 16'($urandom_range(60, 70)) : 16'd1);
      end
      drain();
      model_table.delete();
      rst_cycle();
    end
  endtask

  task automatic test_full_set();
    logic [47:0] macs [$];
    logic [47:0] mac;
    int          lost;
    int          keys;
    use_small = 1;
    allow_loss = 1;
    keys = SMALL_SLOTS + 40;

    // each new key must hold right after its own insert
    for (int n = 0; n < keys; n++) begin
      mac = random_mac();
      macs.push_back(mac);
      frame(n % 2, mac, 16'd100, ALL_DIRS, 1, HIST_AT + 3);
      drain();
      allow_loss = 0;
      probe((n + 1) % 2, mac, 16'd100, DIR_FWD, HIST_AT + 3);
      drain();
      allow_loss = 1;
    end

    // every loss is one overflow event
    lost = 0;
    foreach (macs[i]) begin
      probe(i % 2, macs[i], 16'd100, DIR_FWD, HIST_AT + 3);
      drain();
    end
    lost = losses_seen;
    $display("full_set: %0d keys, %0d slots, %0d lost, %0d overflow events", keys, SMALL_SLOTS,
             lost, seen_stash_ovf);
    if (lost != seen_stash_ovf)
      fail($sformatf("%0d entries lost against %0d stash overflow events", lost, seen_stash_ovf));
    if (lost < keys - SMALL_SLOTS)
      fail($sformatf("%0d keys in %0d slots lost only %0d", keys, SMALL_SLOTS, lost));
  endtask

  // A lookup treats an entry past its forget time as absent, swept or not. The probes sit in
  // the middle of a tick, two ticks away from the limit on either side.
  task automatic test_forget();
    logic   [47:0] kept_mac;
    logic   [47:0] gone_mac;
    logic   [47:0] busy_mac;
    logic   [15:0] busy_seq;
    longint        start;
    tick_period = 600;
    cfg_hist_forget = 16'd6;
    kept_mac = random_mac();
    gone_mac = random_mac();
    busy_mac = random_mac();
    busy_seq = 16'd10;
    while (tick_count != 1) @(negedge clk);
    start = ticks;
    frame(0, kept_mac, 16'd50, ALL_DIRS);
    frame(1, gone_mac, 16'd70, ALL_DIRS);
    frame(0, busy_mac, busy_seq, ALL_DIRS);
    drain();

    while (ticks < start + 8) begin
      while (tick_count != tick_period / 2) @(negedge clk);
      if (ticks == start + 4) expect_dup(1, kept_mac, 16'd50, ALL_DIRS, ALL_DIRS, 0);
      busy_seq = busy_seq + 16'd1;
      frame(1, busy_mac, busy_seq, ALL_DIRS);
      drain();
      while (tick_count != 1) @(negedge clk);
    end

    // eight ticks without an update, past a forget time of six
    while (tick_count != tick_period / 2) @(negedge clk);
    expect_dup(0, gone_mac, 16'd70, ALL_DIRS, 3'b000, 0);
    expect_dup(0, busy_mac, busy_seq - 16'd3, ALL_DIRS, ALL_DIRS, 0);
  endtask

  task automatic wait_mid_tick(longint target);
    while (ticks < target || tick_count != tick_period / 2) @(negedge clk);
  endtask

  // A commit that only gives a refused direction back still writes the entry, so it renews the
  // age that the header gave. Both sources see the same ops, and only the probe times differ.
  task automatic test_refused_age();
    logic   [47:0] kept_mac;
    logic   [47:0] gone_mac;
    longint        start;
    tick_period = 600;
    cfg_hist_forget = 16'd6;
    kept_mac = random_mac();
    gone_mac = random_mac();

    // windows 37 to 100, headers of 90 set forward and interlink
    wait_mid_tick(ticks);
    start = ticks;
    frame(0, kept_mac, 16'd100, DIR_HOST);
    frame(1, gone_mac, 16'd100, DIR_HOST);
    test_op(0, kept_mac, 16'd90, DIR_FWD | DIR_INTER);
    test_op(1, gone_mac, 16'd90, DIR_FWD | DIR_INTER);
    drain();

    // good ends three ticks later with interlink refused
    wait_mid_tick(start + 3);
    end_op(0, kept_mac, 16'd90, 1, 2, DIR_INTER);
    end_op(1, gone_mac, 16'd90, 1, 2, DIR_INTER);
    drain();

    // seven ticks after the headers, four after the commits
    wait_mid_tick(start + 7);
    expect_dup(1, kept_mac, 16'd90, ALL_DIRS, DIR_FWD, 0);

    // seven ticks after the commits
    wait_mid_tick(start + 10);
    expect_dup(0, gone_mac, 16'd90, ALL_DIRS, 3'b000, 0);
    expect_dup(1, gone_mac, 16'd100, DIR_HOST, 3'b000, 0);
  endtask

  // FORGET TIME OF ONE
  // A twin header 2, 3 or 4 cycles behind the commit that created its entry finds the entry in
  // the bypass. The tick is walked across every cycle around the pair, so some headers see a
  // tick after the commit's time and must find the entry forgotten.
  task automatic test_forget_flight();
    logic [47:0] mac;
    logic [15:0] seq;
    int          period;
    period = 9;
    tick_period = period;
    cfg_hist_forget = 16'd1;
    for (int round = 0; round < 4; round++) begin
      for (int gap = 2; gap <= 4; gap++) begin
        for (int phase = 0; phase < period; phase++) begin
          mac = random_mac();
          seq = 16'($urandom);
          drain();
          while (tick_count != phase) @(negedge clk);
          test_op(0, mac, seq, ALL_DIRS);
          end_op(0, mac, seq, 1);
          test_op(1, mac, seq, ALL_DIRS, gap);
          end_op(1, mac, seq, 1);
          test_op(0, mac, seq, random_dirs(), gap);
          end_op(0, mac, seq, 0);
        end
      end
    end
    drain();
    $display("forget_flight: %0d headers found the bypassed entry forgotten, %0d found it live",
             flight_forgets, flight_kept);
    if (flight_forgets == 0 || flight_kept == 0)
      fail("the tick never fell on both sides of a bypassed write");
  endtask

  // SWEEP AGAINST RELOCATION
  // Six sources that share all their candidate rows keep two of them in the stash, and with a
  // tick in every cycle each idle slot carries a relocation, because one entry is always untried. A source left alone in other rows
  // must read as forgotten past one and two wraps of the 16-bit tick stamp.
  task automatic test_sweep_starve();
    bit     [47:0] crowd [$];
    logic   [47:0] lone;
    logic   [15:0] seq;
    longint        start;
    bit            apart;
    tick_period = 1;
    cfg_hist_forget = 16'd40000;
    reloc_rate = 100;
    reloc_flood = 1;
    crs_table_hash_pkg::colliding_macs(random_mac(), SMALL_ROW_W, `CRS_WAYS + 2, crowd);
    do begin
      lone  = random_mac();
      apart = 1;
      for (int w = 0; w < `CRS_WAYS; w++) begin
        if (crs_table_hash_pkg::table_row(
                lone, w, SMALL_ROW_W
            ) == crs_table_hash_pkg::table_row(
                crowd[0], w, SMALL_ROW_W
            ))
          apart = 0;
      end
    end while (!apart);

    start = ticks;
    frame(0, lone, 16'd10, ALL_DIRS);
    seq = 16'd100;
    for (int wrap = 1; wrap <= 2; wrap++) begin
      while (ticks < start + 65536 * wrap + 300) begin
        foreach (crowd[i]) frame(i % 2, crowd[i], seq, ALL_DIRS);
        seq = seq + 16'd1;
        drain();
        repeat (5000) @(negedge clk);
      end
      expect_dup(1, lone, 16'd10, ALL_DIRS, 3'b000, 0);
      expect_dup(0, crowd[wrap], seq - 16'd1, ALL_DIRS, ALL_DIRS, 0);
    end
    if (reloc_slots < 65536) fail($sformatf("only %0d relocation slots", reloc_slots));
  endtask

  // Refused directions come with the COMMIT, four cycles after it issues.
  task automatic test_refused();
    logic [47:0] mac;
    int          losses;
    mac = random_mac();

    // new source: the refused direction stays free for the twin, the others are set
    frame(0, mac, 16'd10, ALL_DIRS);
    drain();
    test_op(0, mac, 16'd11, ALL_DIRS);
    end_op(0, mac, 16'd11, 1, 2, DIR_FWD);
    expect_dup(1, mac, 16'd11, ALL_DIRS, DIR_INTER | DIR_HOST, 0);
    frame(1, mac, 16'd11, DIR_FWD);
    expect_dup(0, mac, 16'd11, ALL_DIRS, ALL_DIRS, 0);

    // in the window, two of three refused
    test_op(1, mac, 16'd5, ALL_DIRS);
    end_op(1, mac, 16'd5, 1, 2, DIR_INTER | DIR_HOST);
    expect_dup(0, mac, 16'd5, ALL_DIRS, DIR_FWD, 0);
    frame(0, mac, 16'd5, DIR_HOST);
    expect_dup(1, mac, 16'd5, ALL_DIRS, DIR_FWD | DIR_HOST, 0);

    // the twin relied on a refused direction: one loss, the twin's own end changes nothing
    losses = want_twin_loss;
    test_op(0, mac, 16'd12, ALL_DIRS);
    test_op(1, mac, 16'd12, ALL_DIRS);
    end_op(0, mac, 16'd12, 1, 2, DIR_HOST);
    end_op(1, mac, 16'd12, 1);
    drain();
    if (want_twin_loss != losses + 1) fail("model missed the loss on a refused direction");
    expect_dup(0, mac, 16'd12, ALL_DIRS, DIR_FWD | DIR_INTER, 0);

    // the twin relied only on a direction that was kept: no loss
    losses = want_twin_loss;
    test_op(1, mac, 16'd13, DIR_FWD | DIR_INTER);
    test_op(0, mac, 16'd13, DIR_FWD | DIR_HOST);
    end_op(1, mac, 16'd13, 1, 2, DIR_INTER);
    end_op(0, mac, 16'd13, 1);
    drain();
    if (want_twin_loss != losses) fail("model counted a loss on a kept direction");
    expect_dup(1, mac, 16'd13, ALL_DIRS, DIR_FWD | DIR_HOST, 0);

    // every direction refused: still one loss, the bits all come back
    losses = want_twin_loss;
    test_op(0, mac, 16'd14, ALL_DIRS);
    test_op(1, mac, 16'd14, DIR_FWD | DIR_INTER);
    end_op(0, mac, 16'd14, 1, 2, ALL_DIRS);
    end_op(1, mac, 16'd14, 1);
    drain();
    if (want_twin_loss != losses + 1) fail("model did not count one loss for a full refusal");
    expect_dup(1, mac, 16'd14, ALL_DIRS, 3'b000, 0);

    // ahead of the window: the window still slides, refused bits are not set
    losses = want_twin_loss;
    test_op(1, mac, 16'd200, ALL_DIRS);
    test_op(0, mac, 16'd200, DIR_INTER, 4);
    end_op(1, mac, 16'd200, 1, 2, DIR_FWD | DIR_INTER);
    end_op(0, mac, 16'd200, 1);
    drain();
    if (want_twin_loss != losses + 1) fail("model missed the loss ahead of the window");
    expect_dup(0, mac, 16'd200, ALL_DIRS, DIR_HOST, 0);
    expect_dup(0, mac, 16'd137, ALL_DIRS, 3'b000, 0);
    expect_dup(0, mac, 16'd136, ALL_DIRS, ALL_DIRS, 1);

    // ahead with everything refused: the window slides with no bit
    frame(0, mac, 16'd300, ALL_DIRS, 1);
    drain();
    test_op(0, mac, 16'd400, ALL_DIRS);
    end_op(0, mac, 16'd400, 1, 2, ALL_DIRS);
    expect_dup(1, mac, 16'd400, ALL_DIRS, 3'b000, 0);
    expect_dup(1, mac, 16'd336, ALL_DIRS, ALL_DIRS, 1);

    // CLEAR ignores the refused set, a twin that relied on it is one loss
    losses = want_twin_loss;
    refuse_noise = 1;
    test_op(0, mac, 16'd401, ALL_DIRS);
    end_op(0, mac, 16'd401, 0);
    expect_dup(1, mac, 16'd401, ALL_DIRS, 3'b000, 0);
    test_op(0, mac, 16'd402, DIR_FWD | DIR_HOST);
    test_op(1, mac, 16'd402, ALL_DIRS);
    end_op(0, mac, 16'd402, 0);
    end_op(1, mac, 16'd402, 1);
    drain();
    if (want_twin_loss != losses + 1) fail("model miscounted the loss on a CLEAR");
    expect_dup(0, mac, 16'd402, ALL_DIRS, DIR_INTER, 0);

    // a refused set with no twin and a commit with none: no loss, nothing else moves
    losses = want_twin_loss;
    for (int n = 0; n < 40; n++) begin
      test_op(n % 2, mac, 16'd403 + 16'(n), ALL_DIRS);
      end_op(n % 2, mac, 16'd403 + 16'(n), 1, 2, 3'(n % 8));
      test_op(1 - n % 2, mac, 16'd403 + 16'(n), ALL_DIRS);
      end_op(1 - n % 2, mac, 16'd403 + 16'(n), 1);
    end
    drain();
    if (want_twin_loss != losses) fail("model counted a loss with no twin");
    for (int n = 0; n < 40; n++) expect_dup(n % 2, mac, 16'd403 + 16'(n), ALL_DIRS, ALL_DIRS, 0);
  endtask

  // Copies of each frame reach A and B at nearby slots, some lost, some bad, some wanting
  // fewer directions, and sources jump ahead, repeat old frames and wrap.
  task automatic test_random(int sources, int frames, bit small_dut, bit lossy);
    logic  [47:0] macs    [];
    logic  [15:0] next_seq[];
    copy_t        waiting [2 ] [$];
    copy_t        copy;
    bit           busy    [2 ];
    copy_t        current [2 ];
    int           ends_in [2 ];
    int           slot;
    int           source;
    int           offset;
    int           port;
    logic  [15:0] seq;
    logic  [ 2:0] dirs;
    logic  [ 2:0] refused;

    use_small = small_dut;
    allow_loss = lossy;
    macs = new[sources];
    next_seq = new[sources];
    foreach (macs[i]) begin
      macs[i] = random_mac();
      next_seq[i] = $urandom_range(0, 3) == 0 ? 16'hFFF0 : 16'($urandom);
    end

    slot = 0;
    for (
        int n = 0;
        n < frames || waiting[0].size() != 0 || waiting[1].size() != 0 || busy[0] || busy[1];
        n++
    ) begin

      // new frame with its two copies
      if (n < frames) begin
        source = $urandom_range(0, sources - 1);
        case ($urandom_range(
            0, 19
        ))
          0: seq = next_seq[source] + 16'($urandom_range(2, 200));
          1: seq = next_seq[source] - 16'($urandom_range(1, 80));
          2: seq = next_seq[source] + 16'($urandom_range(32000, 33500));
          default: seq = next_seq[source];
        endcase
        if (seq - next_seq[source] < 16'd32768) next_seq[source] = seq + 16'd1;
        dirs   = random_dirs();
        offset = $urandom_range(0, 6);
        for (int p = 0; p < 2; p++) begin
          if ($urandom_range(0, 19) == 0) continue;
          copy.mac  = macs[source];
          copy.seq  = seq;
          copy.dirs = $urandom_range(0, 9) == 0 ? 3'($urandom) : dirs;
          copy.good = $urandom_range(0, 14) != 0;
          copy.due  = slot + (p == 0 ? offset : 6 - offset);
          waiting[p].push_back(copy);
        end
      end

      // one op per slot, ports in random order
      port = $urandom_range(0, 1);
      for (int attempt = 0; attempt < 2; attempt++, port = 1 - port) begin
        if (busy[port] && ends_in[port] <= slot) begin
          refused = 3'b000;
          if (refuse_rate != 0 && private_random() % 100 < refuse_rate)
            refused = 3'(1 + private_random() % 7);
          end_op(port, current[port].mac, current[port].seq, current[port].good,
                 2 + 2 * $urandom_range(0, 1), refused);
          busy[port] = 0;
          break;
        end
        if (!busy[port] && waiting[port].size() != 0 && waiting[port][0].due <= slot) begin
          current[port] = waiting[port].pop_front();
          test_op(port, current[port].mac, current[port].seq, current[port].dirs,
                  2 + 2 * $urandom_range(0, 1));
          busy[port] = 1;
          ends_in[port] = slot + $urandom_range(0, 8);
          break;
        end
      end
      slot++;
      if (op_queue.size() > 16) drain();
    end
    drain();
  endtask

  `include "crs_history_tb_race.svh"

  // RESET
  task automatic rst_cycle();
    int waited;
    driving = 0;
    rst_n   = 1'b0;
    repeat (4) @(negedge clk);
    op_queue.delete();
    expects.delete();
    dirs_at.delete();
    records[0] = '0;
    records[1] = '0;
    model_table.delete();
    created.delete();
    key_log.delete();
    loss_floor = 0;
    rst_n = 1'b1;
    waited = 0;
    while (!full_init_done || !small_init_done) begin
      @(negedge clk);
      if (++waited > INIT_LIMIT)
        fail($sformatf("init_done not high %0d cycles after reset", INIT_LIMIT));
    end
    last_issue = cycle;
    last_request = cycle;
    init_cycle = cycle;
    driving = 1;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_CYCLES;
    void'($urandom(seed));
    private_state = 32'h9E3779B9 ^ seed;
    base_name = test_name;
    reloc_rate = 0;
    if (test_name.len() > 6 && test_name.substr(
            test_name.len() - 6, test_name.len() - 1
        ) == "_reloc") begin
      base_name  = test_name.substr(0, test_name.len() - 7);
      reloc_rate = RELOC_RATE;
    end
    void'($value$plusargs("reloc=%d", reloc_rate));
    if (reloc_rate < 0 || reloc_rate > 100) $fatal(1, "+reloc=%0d is not a percentage", reloc_rate);
    refuse_noise = 0;
    refuse_rate = 0;
    reloc_slots = 0;
    reloc_flood = 0;

    rst_n = 1'b0;
    cycle = 0;
    ticks = 0;
    tick = 1'b0;
    tick_period = TICK_SLOW;
    cfg_hist_forget = FORGET_NEVER;
    req_valid = 1'b0;
    req_kind = 2'd0;
    req_port = 2'd0;
    req_mac = 48'd0;
    req_seq = 16'd0;
    req_dirs = 3'd0;
    use_small = 0;
    allow_loss = 0;
    driving = 0;
    last_issue = 0;
    repeat (3) @(negedge clk);
    if (base_name inside {"two_keys", "full_set", "random_small", "evict_twin", "evict_refused",
                          "evict_crowd", "set_race", "set_race_aged", "set_race_touch",
                          "sweep_starve", "stash_victim"})
      use_small = 1;
    rst_cycle();

    case (base_name)
      "twin_same":      test_twin_same();
      "twin_pending":   test_twin_pending();
      "wrap_slide":     test_wrap_slide();
      "slide":          test_slide();
      "behind":         test_behind();
      "dirs_only":      test_dirs_only();
      "two_keys":       test_two_keys();
      "full_set":       test_full_set();
      "forget":         test_forget();
      "refused_age":    test_refused_age();
      "forget_flight":  test_forget_flight();
      "sweep_starve":   test_sweep_starve();
      "set_race":       test_set_race();
      "set_race_full":  test_set_race();
      "set_race_aged":  test_set_race_aged();
      "set_race_touch": test_set_race_touch();
      "stash_victim":   test_stash_victim();
      "random":         test_random(48, 20000, 0, 0);
      "random_many":    test_random(600, 20000, 0, 1);
      "random_small":   test_random(40, 10000, 1, 1);
      "evict_twin":     test_random(200, 20000, 1, 1);
      "evict_crowd":    test_random(300, 20000, 1, 1);
      "refused":        test_refused();
      "random_refused": begin
        refuse_noise = 1;
        refuse_rate  = 15;
        test_random(48, 20000, 0, 0);
      end
      "evict_refused": begin
        refuse_noise = 1;
        refuse_rate  = 15;
        test_random(200, 20000, 1, 1);
      end
      default:          fail("unknown test");
    endcase
    drain();

    // event totals
    if (seen_twin_loss != want_twin_loss)
      fail($sformatf("%0d twin-loss events, model counts %0d", seen_twin_loss, want_twin_loss));
    if (seen_behind < want_behind_min || seen_behind > want_behind_max)
      fail($sformatf(
           "%0d behind events, model allows %0d to %0d",
           seen_behind,
           want_behind_min,
           want_behind_max
           ));
    if (!allow_loss && !(base_name inside {"full_set", "set_race_aged", "set_race_touch", "stash_victim"}) && seen_stash_ovf != 0)
      fail($sformatf("%0d stash overflow events with no set full", seen_stash_ovf));
    if (dup_checks == 0) fail("no response was checked");
    if (reloc_rate != 0 && reloc_slots == 0) fail("no relocation slot was driven");
    // Past capacity a lost source comes back and overwrites another, so the two copies lose
    // different sources and their overflow counts drift either way. Only the count is shown then.
    if (reloc_rate != 0 && base_name != "evict_crowd" && seen_stash_ovf > plain_stash_ovf)
      fail($sformatf(
           "%0d stash overflows with relocation, %0d without", seen_stash_ovf, plain_stash_ovf));

    if (!failed) begin
      $display("%0d ops, %0d answers, %0d twin losses, %0d behind, %0d overflows, %0d seen lost",
               ops_issued, tests_checked, seen_twin_loss, seen_behind, seen_stash_ovf, losses_seen);
      $display("%0d relocation slots at %0d%%, %0d overflows with them, %0d without", reloc_slots,
               reloc_rate, seen_stash_ovf, plain_stash_ovf);
      $display("stash high-water %0d with relocation slots, %0d without", fill_high,
               plain_fill_high);
      $display("TEST PASSED %s", test_name);
    end
    running = 1'b0;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
