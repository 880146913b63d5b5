// Unit testbench of the policers and the rule match against their own models.
`include "crs_defs.vh"

module crs_classifier_tb;

  // The models update state with blocking assignments on purpose, and they work in int
  // and longint, so DUT fields are widened on purpose.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off WIDTHEXPAND */

  localparam int RULES = `CRS_RULES;
  localparam int KEY_W = `CRS_KEY_W;
  localparam int ACT_W = `CRS_ACT_W;
  localparam int FRAC = `CRS_POL_FRAC_W;
  localparam int REFILL = `CRS_POL_REFILL_CYCLES;
  localparam longint PEAK_FULL = longint'(`CRS_POL_PEAK_DEPTH) <<< FRAC;
  localparam int MAX_WIRE = `CRS_POL_PEAK_DEPTH;
  localparam int MIN_WIRE = 84;  // 60 bytes and 24 of overhead
  localparam int LINE_RATE = 24576;  // 3/8 byte per cycle
  localparam longint WATCHDOG_CYCLES = 2000000;

  // DUT SIGNALS
  logic                        clk;
  logic                        rst_n;

  logic                        pol_wr_valid;
  logic [     `CRS_RULE_W-1:0] pol_wr_index;
  logic [`CRS_POL_DEPTH_W-1:0] pol_wr_sigma;
  logic [ `CRS_POL_RATE_W-1:0] pol_wr_rho;
  logic [ `CRS_POL_RATE_W-1:0] pol_wr_peak;
  logic [     `CRS_RULE_W-1:0] pol_rd_index;
  wire  [`CRS_POL_DEPTH_W-1:0] pol_rd_sigma;
  wire  [ `CRS_POL_RATE_W-1:0] pol_rd_rho;
  wire  [ `CRS_POL_RATE_W-1:0] pol_rd_peak;
  wire  [                31:0] pol_rd_level_c;
  wire  [                31:0] pol_rd_level_p;
  wire  [      `CRS_RULES-1:0] pol_pass;
  logic                        debit_valid;
  logic [     `CRS_RULE_W-1:0] debit_index;
  logic [      `CRS_LEN_W-1:0] debit_bytes;

  logic [      `CRS_ACT_W-1:0] cfg_default_action;
  logic                        rule_wr_valid;
  logic [     `CRS_RULE_W-1:0] rule_wr_index;
  logic [      `CRS_KEY_W-1:0] rule_wr_value;
  logic [      `CRS_KEY_W-1:0] rule_wr_mask;
  logic [      `CRS_ACT_W-1:0] rule_wr_action;
  logic [     `CRS_RULE_W-1:0] rule_rd_index;
  wire  [      `CRS_KEY_W-1:0] rule_rd_value;
  wire  [      `CRS_KEY_W-1:0] rule_rd_mask;
  wire  [      `CRS_ACT_W-1:0] rule_rd_action;
  logic [      `CRS_KEY_W-1:0] key;
  logic [      `CRS_RULES-1:0] cls_pass;
  wire                         hit;
  wire  [     `CRS_RULE_W-1:0] hit_index;
  wire  [      `CRS_ACT_W-1:0] action;
  wire                         police_ok;

  crs_policer u_policer (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (pol_wr_valid),
      .wr_index   (pol_wr_index),
      .wr_sigma   (pol_wr_sigma),
      .wr_rho     (pol_wr_rho),
      .wr_peak    (pol_wr_peak),
      .rd_index   (pol_rd_index),
      .rd_sigma   (pol_rd_sigma),
      .rd_rho     (pol_rd_rho),
      .rd_peak    (pol_rd_peak),
      .rd_level_c (pol_rd_level_c),
      .rd_level_p (pol_rd_level_p),
      .pass       (pol_pass),
      .debit_valid(debit_valid),
      .debit_index(debit_index),
      .debit_bytes(debit_bytes)
  );

  crs_classifier u_classifier (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_default_action(cfg_default_action),
      .wr_valid          (rule_wr_valid),
      .wr_index          (rule_wr_index),
      .wr_value          (rule_wr_value),
      .wr_mask           (rule_wr_mask),
      .wr_action         (rule_wr_action),
      .rd_index          (rule_rd_index),
      .rd_value          (rule_rd_value),
      .rd_mask           (rule_rd_mask),
      .rd_action         (rule_rd_action),
      .key               (key),
      .pol_pass          (cls_pass),
      .hit               (hit),
      .hit_index         (hit_index),
      .action            (action),
      .police_ok         (police_ok)
  );

  `include "crs_unit_control.svh"

  // BUCKET MODEL
  // Levels in 2^-16 bytes. Policer r refills in every cycle t with t mod 32 = r,
  // counted from the first cycle out of reset. A write in that cycle wins over the
  // refill, and a debit in it is taken after the capped refill.
  longint m_level_c                                                         [RULES];
  longint m_level_p                                                         [RULES];
  longint m_sigma                                                           [RULES];
  longint m_rho                                                             [RULES];
  longint m_peak                                                            [RULES];
  int     m_turn;
  int     m_inflight;  // refill read last cycle, not yet visible in the DUT
  longint level_checks;
  longint pass_changes;
  longint merges_seen;
  bit     model_on;
  longint rd_checks;

  typedef struct {
    bit     valid;
    int     index;
    longint level_c;
    longint level_p;
    longint sigma;
    longint rho;
    longint peak;
  } pol_read_t;

  pol_read_t pol_expect;  // readback due after the next edge

  task automatic model_reset();
    for (int r = 0; r < RULES; r++) begin
      m_level_c[r] = 0;
      m_level_p[r] = 0;
      m_sigma[r]   = 0;
      m_rho[r]     = 0;
      m_peak[r]    = 0;
    end
    m_turn           = 0;
    m_inflight       = -1;
    pol_expect.valid = 0;
  endtask

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      // Readback is registered, so it shows the rows as they were before the last edge.
      // The refill read at the edge before that had not landed then.
      if (pol_expect.valid && !failed) begin
        longint rd_c;
        longint rd_p;
        rd_c = longint'($signed(pol_rd_level_c));
        rd_p = longint'($signed(pol_rd_level_p));
        rd_checks++;
        if (rd_c != pol_expect.level_c || rd_p != pol_expect.level_p ||
            pol_rd_sigma != pol_expect.sigma || pol_rd_rho != pol_expect.rho ||
            pol_rd_peak != pol_expect.peak)
          fail($sformatf(
               "policer %0d readback %0d/%0d sigma %0d, model %0d/%0d sigma %0d",
               pol_expect.index,
               rd_c,
               rd_p,
               pol_rd_sigma,
               pol_expect.level_c,
               pol_expect.level_p,
               pol_expect.sigma
               ));
      end
      pol_expect.valid   = pol_rd_index != m_inflight;
      pol_expect.index   = pol_rd_index;
      pol_expect.level_c = m_level_c[pol_rd_index] >>> FRAC;
      pol_expect.level_p = m_level_p[pol_rd_index] >>> FRAC;
      pol_expect.sigma   = m_sigma[pol_rd_index];
      pol_expect.rho     = m_rho[pol_rd_index];
      pol_expect.peak    = m_peak[pol_rd_index];
      for (int r = 0; r < RULES; r++) begin
        longint take;
        take = (debit_valid && debit_index == r) ? longint'(debit_bytes) <<< FRAC : 0;
        if (pol_wr_valid && pol_wr_index == r) begin
          m_sigma[r]   = pol_wr_sigma;
          m_rho[r]     = pol_wr_rho;
          m_peak[r]    = pol_wr_peak;
          m_level_c[r] = (longint'(pol_wr_sigma) <<< FRAC) - take;
          m_level_p[r] = PEAK_FULL - take;
        end else begin
          if (r == m_turn) begin
            m_level_c[r] = min2(m_level_c[r] + (m_rho[r] <<< 5), m_sigma[r] <<< FRAC);
            m_level_p[r] = min2(m_level_p[r] + (m_peak[r] <<< 5), PEAK_FULL);
            if (take != 0) merges_seen++;
          end
          m_level_c[r] -= take;
          m_level_p[r] -= take;
        end
      end
      m_inflight = m_turn;
      m_turn = (m_turn + 1) % REFILL;
    end
  end

  function automatic bit m_pass(int r);
    return m_level_c[r] > 0 && m_level_p[r] > 0;
  endfunction

  // The refill read in the last cycle lands at the end of this one, so that
  // policer is compared again from the next cycle.
  bit last_pass[RULES];
  always @(negedge clk) begin
    if (rst_n && model_on && !failed) begin
      for (int r = 0; r < RULES; r++) begin
        longint dut_c;
        longint dut_p;
        if (r == m_inflight) continue;
        dut_c = longint'($signed(u_policer.level_c[r]));
        dut_p = longint'($signed(u_policer.level_p[r]));
        level_checks++;
        if (dut_c != m_level_c[r] || dut_p != m_level_p[r])
          fail($sformatf(
               "policer %0d levels %0d/%0d, model %0d/%0d",
               r,
               dut_c,
               dut_p,
               m_level_c[r],
               m_level_p[r]
               ));
        if (pol_pass[r] != m_pass(r)) fail($sformatf("policer %0d pass %0b", r, pol_pass[r]));
        if (last_pass[r] != m_pass(r)) pass_changes++;
        last_pass[r] = m_pass(r);
      end
    end
  end

  // POLICER DRIVERS
  task automatic pol_idle();
    pol_wr_valid = 1'b0;
    debit_valid  = 1'b0;
  endtask

  task automatic police_set(int r, int sigma, int rho, int peak);
    pol_wr_valid = 1'b1;
    pol_wr_index = r[4:0];
    pol_wr_sigma = sigma[19:0];
    pol_wr_rho   = rho[19:0];
    pol_wr_peak  = peak[19:0];
  endtask

  task automatic debit(int r, int bytes);
    debit_valid = 1'b1;
    debit_index = r[4:0];
    debit_bytes = bytes[11:0];
  endtask

  // Frames are debited only after they passed, as the lookup does.
  task automatic debit_if_pass(int r, int bytes);
    if (m_pass(r)) debit(r, bytes);
  endtask

  task automatic step();
    @(negedge clk);
    pol_idle();
  endtask

  task automatic wait_turn(int r);
    while (m_turn != r) step();
  endtask

  // POLICER TESTS
  // A rate of 0 keeps a level still, so the caps and debits are seen in isolation.
  task automatic test_policer_fill();
    police_set(3, 5000, 0, LINE_RATE + 1);
    step();
    police_set(4, 2000, LINE_RATE, LINE_RATE * 4);
    step();
    police_set(5, 100, 4000, 8000);
    step();
    repeat (200) step();
    // four inputs end the frames they passed on a full bucket
    for (int k = 0; k < 4; k++) begin
      debit(3, MAX_WIRE);
      step();
      step();
    end
    repeat (40) step();
    for (int k = 0; k < 40; k++) begin
      debit(4, MIN_WIRE + k);
      debit(5, MIN_WIRE);
      step();
      repeat (k % 5) step();
    end
    // readback of written and never-written policers
    for (int k = 0; k < 3000; k++) begin
      pol_rd_index = 5'(k);
      step();
    end
  endtask

  // Debits and writes land in the refill read cycle and in the write cycle after it.
  task automatic test_policer_merge();
    for (int r = 0; r < RULES; r++) police_set_step(r, 1000 + 37 * r, 3000 + 100 * r, 90000);
    repeat (64) step();
    for (int round = 0; round < 8; round++) begin
      for (int r = 0; r < RULES; r++) begin
        wait_turn(r);
        case ((round + r) % 6)
          0: debit(r, MIN_WIRE);
          1: begin
            step();
            debit(r, MAX_WIRE);
          end
          2: begin
            debit(r, 200);
            step();
            debit(r, 300);
          end
          3: police_set(r, 700, 2000, 60000);
          4: begin
            step();
            police_set(r, 900, 2500, 70000);
            debit(r, 400);
          end
          default: begin
            debit(r, 500);
            police_set(r, 1200, 1500, 40000);
          end
        endcase
        step();
      end
    end
    repeat (200) step();
    if (merges_seen < 40) fail($sformatf("only %0d debits met a refill", merges_seen));
  endtask

  task automatic police_set_step(int r, int sigma, int rho, int peak);
    police_set(r, sigma, rho, peak);
    step();
  endtask

  // A fast peak refill runs into the 1,566-byte cap while the committed bucket still drains.
  task automatic test_policer_cap();
    police_set(9, 1048575, 1048575, 1048575);
    step();
    police_set(10, 3000, 200000, 1048575);
    step();
    repeat (100) step();
    for (int k = 0; k < 600; k++) begin
      debit_if_pass(9 + k % 2, MAX_WIRE);
      step();
    end
    repeat (500) step();
  endtask

  // A write that meets a debit of its own policer sets the committed level to sigma less the
  // debit. With sigma at or below the debit that level is not above zero, so the policer must stop
  // passing while its peak level still stays above zero.
  task automatic test_policer_write();
    for (int r = 0; r < RULES; r++) police_set_step(r, 20000, 100, 200000);
    repeat (40) step();
    for (int k = 0; k < 64; k++) begin
      int r;
      int bytes;
      r = k % RULES;
      bytes = $urandom_range(MIN_WIRE, MAX_WIRE);
      if (!m_pass(r)) fail($sformatf("policer %0d does not pass before its write", r));
      police_set(r, (k % 2 == 0) ? bytes : $urandom_range(1, bytes - 1), 100, 200000);
      debit(r, bytes);
      step();
      repeat (3) step();
      police_set_step(r, 20000, 100, 200000);
    end
    repeat (100) step();
  endtask

  task automatic test_policer_random(int cycles);
    for (int r = 0; r < RULES; r++)
      police_set_step(r, $urandom_range(1, 20000), $urandom_range(0, 30000), 200000);
    for (int k = 0; k < cycles; k++) begin
      int r;
      r = $urandom_range(0, RULES - 1);
      if ($urandom_range(0, 99) < 40) debit_if_pass(r, $urandom_range(MIN_WIRE, MAX_WIRE));
      if ($urandom_range(0, 999) < 5) begin
        int rho;
        rho = $urandom_range(0, 40000);
        police_set($urandom_range(0, RULES - 1), $urandom_range(1, 1048575), rho, $urandom_range(
                   rho + 1, 1048575));
      end
      pol_rd_index = 5'($urandom_range(0, RULES - 1));
      step();
    end
    repeat (200) step();
  endtask

  // RULE MODEL
  logic [KEY_W-1:0] m_value [RULES];
  logic [KEY_W-1:0] m_mask  [RULES];
  logic [ACT_W-1:0] m_action[RULES];

  typedef struct {
    bit hit;
    int index;
    logic [ACT_W-1:0] action;
    bit police_ok;
  } lookup_t;

  lookup_t             expect_q           [    $];
  lookup_t             stage_q            [    $];
  longint              lookups_checked;
  longint              hits_checked;
  longint              rd_rule_checks;
  logic    [ACT_W-1:0] m_row_action       [RULES];  // action row, one cycle behind the commit
  bit                  act_pend_valid;
  int                  act_pend_index;
  logic    [ACT_W-1:0] act_pend_action;

  // Rule readback due after the next edge
  bit                  rule_expect_valid;
  int                  rule_expect_index;
  logic    [KEY_W-1:0] rule_expect_value;
  logic    [KEY_W-1:0] rule_expect_mask;
  logic    [ACT_W-1:0] rule_expect_action;

  function automatic lookup_t m_lookup(logic [KEY_W-1:0] k);
    lookup_t result;
    result.hit   = 0;
    result.index = 0;
    for (int r = RULES - 1; r >= 0; r--) begin
      if (m_action[r][`CRS_ACT_VALID] && ((k ^ m_value[r]) & m_mask[r]) == '0) begin
        result.hit   = 1;
        result.index = r;
      end
    end
    result.action = result.hit ? m_action[result.index] : '0;
    return result;
  endfunction

  // A key is matched in its own cycle against the rules committed before it. The
  // default action and the policer flags are taken one cycle later.
  bit rule_model_on;
  always @(posedge clk) begin
    if (rst_n && rule_model_on) begin
      if (stage_q.size() > 0) begin
        lookup_t l;
        l = stage_q.pop_front();
        if (l.hit) l.police_ok = cls_pass[l.index];
        else begin
          l.action = cfg_default_action;
          l.action[`CRS_ACT_POLICE] = 1'b0;
          l.police_ok = 0;
        end
        l.action[`CRS_ACT_VALID] = l.hit;
        expect_q.push_back(l);
      end
      stage_q.push_back(m_lookup(key));

      // Readback is registered, so it shows the rows as they were before the last edge.
      // The valid bit lands with value and mask, the other action fields a cycle later.
      if (rule_expect_valid && !failed) begin
        rd_rule_checks++;
        if (rule_rd_value != rule_expect_value || rule_rd_mask != rule_expect_mask ||
            rule_rd_action != rule_expect_action)
          fail($sformatf("rule readback of %0d differs from the model", rule_expect_index));
      end
      rule_expect_valid = 1;
      rule_expect_index = rule_rd_index;
      rule_expect_value = m_value[rule_rd_index];
      rule_expect_mask = m_mask[rule_rd_index];
      rule_expect_action = m_row_action[rule_rd_index];
      rule_expect_action[`CRS_ACT_VALID] = m_action[rule_rd_index][`CRS_ACT_VALID];
      if (act_pend_valid) m_row_action[act_pend_index] = act_pend_action;
      act_pend_valid  = rule_wr_valid;
      act_pend_index  = rule_wr_index;
      act_pend_action = rule_wr_action;
      if (rule_wr_valid) begin
        m_value[rule_wr_index]  = rule_wr_value;
        m_mask[rule_wr_index]   = rule_wr_mask;
        m_action[rule_wr_index] = rule_wr_action;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && rule_model_on && !failed) begin
      if (expect_q.size() > 0) begin
        lookup_t l;
        l = expect_q.pop_front();
        lookups_checked++;
        if (l.hit) hits_checked++;
        if (hit != l.hit || (l.hit && hit_index != l.index) || action != l.action ||
            police_ok != l.police_ok)
          fail($sformatf(
               "lookup hit %0b index %0d action %h ok %0b, model %0b %0d %h %0b",
               hit,
               hit_index,
               action,
               police_ok,
               l.hit,
               l.index,
               l.action,
               l.police_ok
               ));
      end
    end
  end

  // RULE DRIVERS
  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Rules draw their values from a few keys and mask few bits, so they overlap often.
  logic [KEY_W-1:0] key_pool[8];

  task automatic rule_commit(int r);
    logic [KEY_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < 4; b++) mask[$urandom_range(0, KEY_W-1)] = 1'b1;
    if ($urandom_range(0, 9) == 0) mask = '0;
    rule_wr_valid = 1'b1;
    rule_wr_index = 5'(r);
    rule_wr_value = key_pool[$urandom_range(0, 7)] ^ (random_key() & ~mask);
    rule_wr_mask = mask;
    rule_wr_action = 13'($urandom()) & 13'h1FF1;  // the staging registers clear bits 3:1
    rule_wr_action[`CRS_ACT_VALID] = $urandom_range(0, 9) != 0;
  endtask

  task automatic test_rules(int cycles);
    for (int k = 0; k < 8; k++) key_pool[k] = random_key();
    for (int r = 0; r < RULES; r++) begin
      if ($urandom_range(0, 1) == 0) begin
        @(negedge clk);
        rule_commit(r);
        @(negedge clk);
        rule_wr_valid = 1'b0;
      end
    end
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      rule_wr_valid = 1'b0;
      key = ($urandom_range(0, 3) == 0) ? random_key() : key_pool[$urandom_range(0, 7)];
      cls_pass = $urandom();
      rule_rd_index = 5'($urandom_range(0, RULES - 1));
      if ($urandom_range(0, 19) == 0) rule_commit($urandom_range(0, RULES - 1));
      if ($urandom_range(0, 199) == 0) cfg_default_action = 13'($urandom());
    end
    @(negedge clk);
    rule_wr_valid = 1'b0;
    repeat (5) @(negedge clk);
    if (hits_checked < cycles / 10)
      fail($sformatf("only %0d hits in %0d lookups", hits_checked, lookups_checked));
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "policer_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    cycle = 0;
    model_on = 0;
    rule_model_on = 0;
    pol_idle();
    pol_wr_index = '0;
    pol_wr_sigma = '0;
    pol_wr_rho = '0;
    pol_wr_peak = '0;
    pol_rd_index = 5'd4;
    debit_index = '0;
    debit_bytes = '0;
    cfg_default_action = `CRS_RST_DEFAULT_ACTION;
    rule_wr_valid = 1'b0;
    rule_wr_index = '0;
    rule_wr_value = '0;
    rule_wr_mask = '0;
    rule_wr_action = '0;
    rule_rd_index = '0;
    key = '0;
    cls_pass = '0;
    for (int r = 0; r < RULES; r++) begin
      m_value[r] = '0;
      m_mask[r] = '0;
      m_action[r] = '0;
      m_row_action[r] = '0;
    end
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model_on = 1;
    rule_model_on = 1;

    case (test_name)
      "policer_fill":   test_policer_fill();
      "policer_merge":  test_policer_merge();
      "policer_cap":    test_policer_cap();
      "policer_write":  test_policer_write();
      "policer_random": test_policer_random(40000);
      "rules":          test_rules(20000);
      default:          fail("unknown test");
    endcase

    if (level_checks == 0) fail("no policer level was checked");
    if (test_name.substr(0, 6) == "policer") begin
      if (pass_changes < 2) fail($sformatf("pass flags changed only %0d times", pass_changes));
      if (rd_checks == 0) fail("no policer readback was checked");
    end else if (lookups_checked == 0 || rd_rule_checks == 0) begin
      fail("no lookup or rule readback was checked");
    end

    if (!failed) begin
      $display("%0d level checks, %0d pass changes, %0d refills merged, %0d readbacks",
               level_checks, pass_changes, merges_seen, rd_checks);
      $display("%0d lookups, %0d hits, %0d rule readbacks", lookups_checked, hits_checked,
               rd_rule_checks);
      $display("TEST PASSED %s", test_name);
    end
    running = 1'b0;
  end

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on BLKSEQ */

endmodule
