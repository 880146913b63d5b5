// Unit testbench of the register block's event and rule counters against plain event counts.
`include "crs_defs.vh"

module crs_counters_tb;

  import crs_rng_pkg::*;

  localparam int EV_N = `CRS_EV_N;
  localparam int RULES = `CRS_RULES;
  localparam int WORDS = 256;
  localparam int RULE_BASE = 128;
  localparam int MAX_LEN = (1 << `CRS_LEN_W) - 1;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam longint WRAP = 64'h1_0000_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // DUT SIGNALS
  logic clk = 1'b0;  // set here, so that no falling edge comes at time zero
  logic rst_n;

  `include "crs_tb_axil.svh"

  logic                       init_done;
  logic [           EV_N-1:0] ev;
  logic                       rule_hit_valid;
  logic [    `CRS_RULE_W-1:0] rule_hit_index;
  logic                       rule_hit_policed;
  logic                       rule_bytes_valid;
  logic [    `CRS_RULE_W-1:0] rule_bytes_index;
  logic [     `CRS_LEN_W-1:0] rule_bytes_len;
  wire                        tbl_req_valid;
  wire  [     `CRS_TBL_W-1:0] tbl_req_table;
  wire  [`CRS_TBL_SLOT_W-1:0] tbl_req_slot;
  wire                        tick;
  wire                        irq;

  crs_csr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (axil_awaddr),
      .s_axil_awprot     (axil_awprot),
      .s_axil_awvalid    (axil_awvalid),
      .s_axil_awready    (axil_awready),
      .s_axil_wdata      (axil_wdata),
      .s_axil_wstrb      (axil_wstrb),
      .s_axil_wvalid     (axil_wvalid),
      .s_axil_wready     (axil_wready),
      .s_axil_bresp      (axil_bresp),
      .s_axil_bvalid     (axil_bvalid),
      .s_axil_bready     (axil_bready),
      .s_axil_araddr     (axil_araddr),
      .s_axil_arprot     (axil_arprot),
      .s_axil_arvalid    (axil_arvalid),
      .s_axil_arready    (axil_arready),
      .s_axil_rdata      (axil_rdata),
      .s_axil_rresp      (axil_rresp),
      .s_axil_rvalid     (axil_rvalid),
      .s_axil_rready     (axil_rready),
      .init_done         (init_done),
      .reboot_active     (1'b0),
      .hist_stash_fill   ('0),
      .ev                (ev),
      .cfg_own_mac       (),
      .cfg_ring_on       (),
      .cfg_redbox_on     (),
      .cfg_net_id        (),
      .cfg_sup_da        (),
      .cfg_node_forget   (),
      .cfg_hist_forget   (),
      .cfg_proxy_forget  (),
      .cfg_reboot        (),
      .cfg_sup_interval  (),
      .cfg_maxf_express  (),
      .cfg_maxf_normal   (),
      .cfg_quota_express (),
      .cfg_quota_normal  (),
      .cfg_default_action(),
      .rule_wr_valid     (),
      .rule_wr_index     (),
      .rule_wr_value     (),
      .rule_wr_mask      (),
      .rule_wr_action    (),
      .rule_rd_index     (),
      .rule_rd_value     ('0),
      .rule_rd_mask      ('0),
      .rule_rd_action    ('0),
      .pol_wr_valid      (),
      .pol_wr_index      (),
      .pol_wr_sigma      (),
      .pol_wr_rho        (),
      .pol_wr_peak       (),
      .pol_rd_index      (),
      .pol_rd_sigma      ('0),
      .pol_rd_rho        ('0),
      .pol_rd_peak       ('0),
      .pol_rd_level_c    ('0),
      .pol_rd_level_p    ('0),
      .rule_hit_valid    (rule_hit_valid),
      .rule_hit_index    (rule_hit_index),
      .rule_hit_policed  (rule_hit_policed),
      .rule_bytes_valid  (rule_bytes_valid),
      .rule_bytes_index  (rule_bytes_index),
      .rule_bytes_len    (rule_bytes_len),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req_ready     (1'b0),
      .tbl_req_table     (tbl_req_table),
      .tbl_req_slot      (tbl_req_slot),
      .tbl_rsp_valid     (1'b0),
      .tbl_rsp_data      ('0),
      .tick              (tick),
      .irq               (irq)
  );

  `include "crs_unit_control.svh"

  // Event lines draw every cycle, so they keep a stream apart from the test's
  crs_rng event_rng = seeded_stream(0);

  // COUNTER LIST
  // The counters that the specification lists, and the register word of each model word.
  bit used[WORDS];

  initial begin
    for (int w = 0; w < WORDS; w++) used[w] = 0;
    for (int n = 0; n < 64; n++) used[n] = 1;
    for (int e = 0; e < 4; e++) for (int k = 0; k <= 5; k++) used[64+8*e+k] = 1;
    for (int g = 0; g < 8; g++) used[96+g] = 1;
    for (int r = 0; r < RULES; r++) for (int k = 0; k < 3; k++) used[RULE_BASE+4*r+k] = 1;
  end

  function automatic logic [`CRS_AXIL_ADDR_W-1:0] word_address(int word);
    if (word < RULE_BASE) return `CRS_AXIL_ADDR_W'(32'(`CRS_REG_COUNTER) + 4 * word);
    return `CRS_AXIL_ADDR_W'(32'(`CRS_REG_RULE_COUNTERS) + 4 * (word - RULE_BASE));
  endfunction

  // STIMULUS
  // Each event line pulses in a cycle with its own probability in percent. Rule hits and byte
  // updates come at most every other cycle, as the lookup issues them.
  int line_percent                                          [EV_N];
  int hit_percent;
  int bytes_percent;
  int bytes_parity;
  int policed_percent;
  int rule_focus;  // -1 spreads rule events over every rule
  bit max_length;

  task automatic set_lines(int percent);
    for (int n = 0; n < EV_N; n++) line_percent[n] = percent;
  endtask

  task automatic random_lines();
    for (int n = 0; n < EV_N; n++) begin
      case ($urandom_range(
          3
      ))
        0: line_percent[n] = 0;
        1: line_percent[n] = 100;
        2: line_percent[n] = 50;
        default: line_percent[n] = $urandom_range(1, 99);
      endcase
    end
  endtask

  task automatic quiet();
    set_lines(0);
    hit_percent   = 0;
    bytes_percent = 0;
  endtask

  function automatic logic [`CRS_RULE_W-1:0] pick_rule();
    if (rule_focus >= 0) return `CRS_RULE_W'(rule_focus);
    return `CRS_RULE_W'(event_rng.range(0, RULES - 1));
  endfunction

  // A single pulse of one line, or of a policed rule hit, in cycle pulse_at
  localparam int PULSE_NONE = -1;
  localparam int PULSE_POLICED = -2;
  int     pulse_line = PULSE_NONE;
  longint pulse_at;

  always @(negedge clk) begin
    for (int n = 0; n < EV_N; n++) begin
      if (n == pulse_line) ev[n] <= (cycle == pulse_at);
      else if (line_percent[n] <= 0) ev[n] <= 1'b0;
      else if (line_percent[n] >= 100) ev[n] <= 1'b1;
      else ev[n] <= event_rng.range(0, 99) < line_percent[n];
    end
    if (pulse_line == PULSE_POLICED) begin
      rule_hit_valid   <= (cycle == pulse_at);
      rule_hit_index   <= pick_rule();
      rule_hit_policed <= 1'b1;
    end else begin
      rule_hit_valid   <= (cycle % 2 == 0) && (event_rng.range(0, 99) < hit_percent);
      rule_hit_index   <= pick_rule();
      rule_hit_policed <= event_rng.range(0, 99) < policed_percent;
    end
    rule_bytes_valid <= ((cycle + longint'(bytes_parity)) % 2 == 0) && !rule_bytes_valid &&
        (event_rng.range(
        0, 99
    ) < bytes_percent);
    rule_bytes_index <= pick_rule();
    rule_bytes_len <= max_length ? `CRS_LEN_W'(MAX_LEN) : `CRS_LEN_W'(event_rng.range(0, MAX_LEN));
  end

  // EVENT MODEL
  // model[w] holds the events of word w before the current cycle. A read accepted in cycle a must
  // include every event before a and may include the events of cycle a.
  longint model                 [WORDS];
  longint read_low;
  longint read_high;
  int     read_word;
  bit     read_seen;
  longint reads_checked;
  longint reads_with_same_cycle;

  function automatic longint add_of(int word);
    if (word < RULE_BASE) return (word < EV_N && used[word]) ? longint'(ev[word]) : 0;
    if (word == RULE_BASE + 4 * int'(rule_hit_index) + 0) return longint'(rule_hit_valid);
    if (word == RULE_BASE + 4 * int'(rule_hit_index) + 2)
      return longint'(rule_hit_valid && rule_hit_policed);
    if (word == RULE_BASE + 4 * int'(rule_bytes_index) + 1)
      return rule_bytes_valid ? longint'(rule_bytes_len) : 0;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) model[w] = 0;
    end else begin
      if (axil_arvalid && axil_arready) begin
        read_seen = 1;
        read_word = -1;
        for (int w = 0; w < WORDS; w++) if (word_address(w) == axil_araddr) read_word = w;
        if (read_word >= 0) begin
          read_low  = model[read_word];
          read_high = model[read_word] + add_of(read_word);
        end
      end
      for (int n = 0; n < EV_N; n++) if (used[n] && ev[n]) model[n] = model[n] + 1;
      if (rule_hit_valid) begin
        model[RULE_BASE+4*rule_hit_index+0] = model[RULE_BASE+4*rule_hit_index+0] + 1;
        if (rule_hit_policed)
          model[RULE_BASE+4*rule_hit_index+2] = model[RULE_BASE+4*rule_hit_index+2] + 1;
      end
      if (rule_bytes_valid)
        model[RULE_BASE+4*rule_bytes_index+1] = model[RULE_BASE+4*rule_bytes_index+1] +
            longint'(rule_bytes_len);
    end
  end

  // READS
  task automatic read_check(int word);
    logic [31:0] value;
    logic [ 1:0] resp;
    longint low, high;
    resp = (word >= RULE_BASE && (word - RULE_BASE) % 4 == 3) ? RESP_SLVERR : RESP_OKAY;
    read_seen = 0;
    u_axil.read(word_address(word), value, resp);
    if (!read_seen || read_word != word) begin
      fail($sformatf("read of word %0d was not seen at acceptance", word));
      return;
    end
    if (!used[word]) begin
      if (value != 0) fail($sformatf("unused word %0d reads 0x%08h", word, value));
      return;
    end
    low  = read_low % WRAP;
    high = read_high % WRAP;
    if (longint'(value) != low && longint'(value) != high)
      fail($sformatf(
           "word %0d reads %0d, the events before acceptance are %0d and with its cycle %0d",
           word,
           value,
           low,
           high
           ));
    reads_checked++;
    if (low != high && longint'(value) == high) reads_with_same_cycle++;
  endtask

  task automatic read_random();
    int word;
    word = ($urandom_range(2) == 0) ? $urandom_range(EV_N - 1) : RULE_BASE + $urandom_range(127);
    read_check(word);
  endtask

  bit reads_on;
  bit reader_busy;

  initial begin
    reads_on = 0;
    reader_busy = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      while (reads_on && !failed) begin
        reader_busy = 1;
        read_random();
        reader_busy = 0;
      end
    end
  end

  task automatic stop_reads();
    reads_on = 0;
    while (reader_busy) @(posedge clk);
  endtask

  task automatic read_all();
    for (int w = 0; w < WORDS; w++) if (w < EV_N || w >= RULE_BASE) read_check(w);
  endtask

  // Every word read with no event in flight must match the model exactly.
  task automatic settle_and_read_all();
    stop_reads();
    quiet();
    repeat (8) @(posedge clk);
    read_all();
  endtask

  // INTERRUPT STATUS TIMING
  // A status bit follows the counters of its event: a read accepted after the cycle of the event
  // sees the bit set, and a read accepted before it sees the bit clear.
  localparam logic [`CRS_AXIL_ADDR_W-1:0] IRQ_STATUS = `CRS_REG_IRQ_STATUS;
  longint irq_accepted;

  always @(posedge clk) begin
    if (rst_n && axil_arvalid && axil_arready && axil_araddr == IRQ_STATUS) irq_accepted = cycle;
  end

  typedef struct {
    int line;
    int bit_index;
  } irq_source_t;

  irq_source_t irq_sources[$];

  task automatic list_irq_sources();
    irq_sources.delete();
    for (int p = 0; p < 4; p++) begin
      irq_sources.push_back('{`CRS_EV_IN_BASE(p) + `CRS_EV_RX_BAD_FCS, `CRS_IRQ_RX_ERROR});
      irq_sources.push_back('{`CRS_EV_IN_BASE(p) + `CRS_EV_RX_SIZE_ERR, `CRS_IRQ_RX_ERROR});
      irq_sources.push_back('{`CRS_EV_IN_BASE(p) + `CRS_EV_RX_TRUNC, `CRS_IRQ_RX_ERROR});
      irq_sources.push_back('{`CRS_EV_IN_BASE(p) + `CRS_EV_SA_DROP, `CRS_IRQ_SA_DROP});
      irq_sources.push_back('{`CRS_EV_OUT_BASE(p) + `CRS_EV_DROP_EXPRESS, `CRS_IRQ_QUEUE_DROP});
      irq_sources.push_back('{`CRS_EV_OUT_BASE(p) + `CRS_EV_DROP_NORMAL, `CRS_IRQ_QUEUE_DROP});
      irq_sources.push_back('{`CRS_EV_OUT_BASE(p) + `CRS_EV_PRED_MISMATCH, `CRS_IRQ_PRED_MISMATCH});
    end
    irq_sources.push_back('{`CRS_EV_GLOBAL_BASE + `CRS_EV_BEHIND, `CRS_IRQ_BEHIND});
    irq_sources.push_back('{`CRS_EV_GLOBAL_BASE + `CRS_EV_TWIN_LOSS, `CRS_IRQ_TWIN_LOSS});
    irq_sources.push_back('{`CRS_EV_GLOBAL_BASE + `CRS_EV_STASH_OVF, `CRS_IRQ_STASH_OVF});
    irq_sources.push_back('{`CRS_EV_GLOBAL_BASE + `CRS_EV_NODE_REFUSED, `CRS_IRQ_NODE_REFUSED});
    irq_sources.push_back('{`CRS_EV_GLOBAL_BASE + `CRS_EV_PROXY_REFUSED, `CRS_IRQ_PROXY_REFUSED});
    irq_sources.push_back('{PULSE_POLICED, `CRS_IRQ_POLICER_DROP});
  endtask

  task automatic test_irq_window();
    int offsets[-8:8];
    int source;
    int delta;
    int offset;
    longint start;
    logic [31:0] status;
    bit bit_set;
    quiet();
    policed_percent = 0;
    foreach (offsets[k]) offsets[k] = 0;
    list_irq_sources();
    repeat (300) @(posedge clk);
    for (int trial = 0; trial < 40 * irq_sources.size(); trial++) begin
      source = trial % irq_sources.size();
      u_axil.write(IRQ_STATUS, 32'hFFFF_FFFF);
      repeat (4) @(posedge clk);

      // The read goes out four cycles after start, so the offsets cover both sides of the pulse
      start = cycle;
      delta = $urandom_range(7) - 3;
      pulse_at = start + 4 + longint'(delta);
      pulse_line = irq_sources[source].line;
      repeat (3) @(posedge clk);
      irq_accepted = -1;
      u_axil.read(IRQ_STATUS, status);
      while (cycle <= pulse_at + 2) @(posedge clk);
      pulse_line = PULSE_NONE;

      offset  = int'(irq_accepted - pulse_at);
      bit_set = status[irq_sources[source].bit_index];
      if (irq_accepted < 0) fail("the status read was not seen at acceptance");
      else if (offset >= 1 && !bit_set)
        fail($sformatf("status bit %0d clear in a read accepted %0d cycles after its event",
                       irq_sources[source].bit_index, offset));
      else if (offset <= -1 && bit_set)
        fail($sformatf("status bit %0d set in a read accepted %0d cycles before its event",
                       irq_sources[source].bit_index, -offset));
      else if (offset < -8 || offset > 8) fail($sformatf("status read %0d cycles off", offset));
      if (failed) return;
      offsets[offset]++;
    end
    for (int k = -2; k <= 2; k++)
      if (offsets[k] == 0) fail($sformatf("no status read accepted %0d cycles from its event", k));
    $display("status reads by offset from the event: -2 %0d, -1 %0d, 0 %0d, 1 %0d, 2 %0d",
             offsets[-2], offsets[-1], offsets[0], offsets[1], offsets[2]);

    // The single pulses also went to the counters
    repeat (6) settle_and_read_all();
  endtask

  // RESET
  task automatic reset_block(int cycles);
    stop_reads();
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (cycles) @(negedge clk);
    fork
      begin
        // Accepted in the first cycle after reset.
        int word;
        word = ($urandom_range(1) == 1) ? $urandom_range(63) :
            RULE_BASE + 4 * $urandom_range(RULES - 1);
        read_check(word);
      end
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    reads_on = 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else if (cycle % 256 == 0) init_done <= 1'b1;
  end

  // TESTS
  task automatic test_stress();
    reads_on = 1;
    for (int phase = 0; phase < 12; phase++) begin
      case (phase % 4)
        0: set_lines(100);
        1: random_lines();
        2: set_lines(2);
        default: random_lines();
      endcase
      hit_percent = (phase % 3 == 2) ? 30 : 100;
      bytes_percent = (phase % 3 == 1) ? 50 : 100;
      bytes_parity = phase % 2;
      policed_percent = (phase % 2 == 0) ? 100 : 20;
      rule_focus = (phase % 4 == 0) ? int'($urandom_range(RULES - 1)) : -1;
      max_length = (phase % 2 == 0);
      repeat (15000) @(posedge clk);
      if (failed) return;
    end
    settle_and_read_all();
  endtask

  task automatic test_wrap();
    int word;
    longint start;
    rule_focus = int'($urandom_range(RULES - 1));
    word = RULE_BASE + 4 * rule_focus + 1;
    set_lines(100);
    hit_percent = 100;
    bytes_percent = 100;
    policed_percent = 50;
    max_length = 1;
    reads_on = 1;
    start = model[word];
    while (model[word] < WRAP + 200000 && !failed) repeat (1000) @(posedge clk);
    if (failed) return;
    settle_and_read_all();
    if (model[word] - start < WRAP) fail("the byte counter did not wrap");
  endtask

  task automatic test_reset();
    reads_on = 1;
    for (int round = 0; round < 6; round++) begin
      random_lines();
      if (round % 2 == 0) set_lines(100);
      hit_percent = 100;
      bytes_percent = 100;
      bytes_parity = round % 2;
      policed_percent = 50;
      rule_focus = -1;
      max_length = 0;
      repeat ($urandom_range(300, 3000)) @(posedge clk);
      if (failed) return;
      reset_block($urandom_range(1, 5));
      repeat ($urandom_range(100, 1500)) @(posedge clk);
      if (failed) return;
    end
    settle_and_read_all();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "stress";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    init_done = 1'b0;
    cycle = 0;
    reads_checked = 0;
    reads_with_same_cycle = 0;
    bytes_parity = 0;
    policed_percent = 0;
    rule_focus = -1;
    max_length = 0;
    quiet();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "stress": test_stress();
      "wrap":   test_wrap();
      "reset":  test_reset();
      "irq_window": test_irq_window();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    if (!failed && u_axil.response_errors != 0)
      fail($sformatf(
           "%0d response errors, first: %s", u_axil.response_errors, u_axil.first_response_error));
    if (!failed && reads_checked < 1000)
      fail($sformatf("only %0d counter reads were checked", reads_checked));
    if (!failed) begin
      $display("%0d counter reads checked, %0d of them with an event of their own cycle",
               reads_checked, reads_with_same_cycle);
      $display(
          "longest merge wait %0d cycles, fullest pending counts %0d events, %0d hits, %0d bytes",
          u_dut.u_counters.u_counters_checker.longest_wait,
          u_dut.u_counters.u_counters_checker.fullest[1],
          u_dut.u_counters.u_counters_checker.fullest[2],
          u_dut.u_counters.u_counters_checker.fullest[3]);
      $display("TEST PASSED %s", test_name);
    end
    running = 1'b0;
    $finish;
  end

endmodule
