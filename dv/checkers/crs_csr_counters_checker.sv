// Assertions bound into crs_csr_counters.
`include "crs_defs.vh"

module crs_csr_counters_checker (
    input logic                       clk,
    input logic                       rst_n,
    input logic [      `CRS_EV_N-1:0] event_pulse,
    input logic                       hit_valid,
    input logic                       bytes_valid,
    input logic                       hit_valid_reg,
    input logic [    `CRS_RULE_W-1:0] hit_index_reg,
    input logic                       hit_policed_reg,
    input logic                       bytes_valid_reg,
    input logic [    `CRS_RULE_W-1:0] bytes_index_reg,
    input logic [     `CRS_LEN_W-1:0] bytes_len_reg,
    input logic                       take_valid,
    input logic [`CRS_CNT_ADDR_W-1:0] pick_address,
    input logic [               19:0] pick_pending,
    input logic                       issue_read,
    input logic                       issue_init,
    input logic                       issue_sweep,
    input logic                       read_valid,
    input logic                       read_done,
    input logic                       read_written,
    input logic                       init_reg
);

  localparam int WORDS = 1 << `CRS_CNT_ADDR_W;
  localparam int RULE_BASE = `CRS_CNT_RULE_BASE;
  localparam longint MERGE_LIMIT = 484;  // cycles between two merges of one word
  localparam int INIT_LIMIT = 256;  // cycles of the first pass with reads in between
  localparam int READ_WAIT_LIMIT = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WORD MAP
  // Used words, their kind and their pending capacity, from the counter list of the specification.
  localparam int KIND_NONE = 0;
  localparam int KIND_EVENT = 1;
  localparam int KIND_FRAMES = 2;
  localparam int KIND_BYTES = 3;
  localparam int KIND_POLICED = 4;

  int kind[WORDS];
  longint capacity[WORDS];

  initial begin
    now = 0;
    longest_wait = 0;
    for (int k = 0; k <= KIND_POLICED; k++) fullest[k] = 0;
    for (int w = 0; w < WORDS; w++) begin
      kind[w] = KIND_NONE;
      capacity[w] = 0;
    end
    for (int n = 0; n < 64; n++) kind[n] = KIND_EVENT;
    for (int e = 0; e < 4; e++)
    for (int k = 0; k <= `CRS_EV_PRED_MISMATCH; k++) kind[64+8*e+k] = KIND_EVENT;
    for (int g = 0; g < `CRS_GEV_W; g++) kind[96+g] = KIND_EVENT;
    for (int n = 0; n < RULE_BASE; n++) if (kind[n] == KIND_EVENT) capacity[n] = (1 << 9) - 1;
    for (int r = 0; r < `CRS_RULES; r++) begin
      kind[RULE_BASE+4*r+0] = KIND_FRAMES;
      kind[RULE_BASE+4*r+1] = KIND_BYTES;
      kind[RULE_BASE+4*r+2] = KIND_POLICED;
      capacity[RULE_BASE+4*r+0] = (1 << 8) - 1;
      capacity[RULE_BASE+4*r+1] = (1 << 20) - 1;
      capacity[RULE_BASE+4*r+2] = (1 << 8) - 1;
    end
  end

  // SHADOW PENDING COUNTS
  // Each used word counts its own events since its last take, without a width limit, so a pending
  // count that would wrap shows as a count over its capacity. A take keeps the event of its own
  // cycle, as the design does.
  localparam longint SCAN_PERIOD = 64;

  longint shadow[WORDS];
  longint last_take[WORDS];
  longint now;
  longint longest_wait;
  longint fullest[KIND_POLICED+1];

  function automatic void count(int word, longint add);
    shadow[word] = shadow[word] + add;
    if (shadow[word] > fullest[kind[word]]) fullest[kind[word]] = shadow[word];
    a_pending_fits :
    assert (shadow[word] <= capacity[word])
    else
      $error(
          "word %0d pending count %0d is over its capacity %0d", word, shadow[word], capacity[word]
      );
  endfunction

  function automatic void check_age(int word);
    if (now - last_take[word] > longest_wait) longest_wait = now - last_take[word];
    a_merge_interval :
    assert (now - last_take[word] <= MERGE_LIMIT)
    else $error("word %0d waits %0d cycles for a merge", word, now - last_take[word]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) begin
        shadow[w] = 0;
        last_take[w] = now;
      end
    end else begin
      if (issue_read) begin
        a_read_exact :
        assert (longint'(pick_pending) == shadow[int'(pick_address)])
        else
          $error(
              "read of word %0d added %0d, its events since the last take are %0d",
              pick_address,
              pick_pending,
              shadow[int'(pick_address)]
          );
      end
      if (take_valid) begin
        int word;
        word = int'(pick_address);
        a_take_exact :
        assert (longint'(pick_pending) == shadow[word])
        else
          $error(
              "word %0d took %0d, its events since the last take are %0d",
              word,
              pick_pending,
              shadow[word]
          );
        check_age(word);
        shadow[word] = 0;
        last_take[word] = now;
      end
      for (int n = 0; n < `CRS_EV_N; n++) if (kind[n] == KIND_EVENT && event_pulse[n]) count(n, 1);
      if (hit_valid_reg) count(RULE_BASE + 4 * int'(hit_index_reg) + 0, 1);
      if (hit_policed_reg) count(RULE_BASE + 4 * int'(hit_index_reg) + 2, 1);
      if (bytes_valid_reg)
        count(RULE_BASE + 4 * int'(bytes_index_reg) + 1, longint'(bytes_len_reg));
      if (now % SCAN_PERIOD == 0)
        for (int w = 0; w < WORDS; w++) if (kind[w] != KIND_NONE) check_age(w);
    end
    now = now + 1;
  end

  // OPS
  localparam int READ_GAP = 3;  // cycles between two reads of the RAM for registers

  int read_gap_q;
  int read_wait_q;
  int init_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_gap_q    <= READ_GAP;
      read_wait_q   <= 0;
      init_cycles_q <= 0;
    end else begin
      if (issue_read) read_gap_q <= 0;
      else if (read_gap_q < READ_GAP) read_gap_q <= read_gap_q + 1;
      read_wait_q <= (read_valid && !read_done) ? read_wait_q + 1 : 0;
      if (init_reg) init_cycles_q <= init_cycles_q + 1;
    end
  end

  // The merge interval rests on these two: at most one rule update of each kind every other
  // cycle, and reads of the RAM for registers at least four cycles apart.
  a_hits_apart :
  assert property (hit_valid |=> !hit_valid);

  a_bytes_apart :
  assert property (bytes_valid |=> !bytes_valid);

  a_reads_apart :
  assert property (issue_read |-> read_gap_q >= READ_GAP);

  a_read_wait :
  assert property (read_wait_q <= READ_WAIT_LIMIT);

  a_init_bound :
  assert property (init_cycles_q <= INIT_LIMIT);

  a_take_used :
  assert property (take_valid |-> kind[pick_address] != KIND_NONE);

  a_read_used :
  assert property (read_valid |-> kind[pick_address] != KIND_NONE);

  a_one_issue :
  assert property ($onehot0({issue_read, issue_init, issue_sweep}));

  // CORNERS
  c_read_written_in_init :
  cover property (issue_read && init_reg && read_written);

  c_read_unwritten_in_init :
  cover property (issue_read && init_reg && !read_written);

  c_take_with_event :
  cover property (take_valid && int'(pick_address) < RULE_BASE && event_pulse[pick_address[6:0]]);

  c_bytes_take_with_update :
  cover property (take_valid && int'(pick_address) >= RULE_BASE && pick_address[1:0] == `CRS_CNT_BYTES &&
                  bytes_valid_reg && bytes_index_reg == pick_address[`CRS_RULE_W+1:2]);

endmodule

bind crs_csr_counters crs_csr_counters_checker u_counters_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .event_pulse    (event_pulse),
    .hit_valid      (hit_valid),
    .bytes_valid    (bytes_valid),
    .hit_valid_reg  (hit_valid_reg),
    .hit_index_reg  (hit_index_reg),
    .hit_policed_reg(hit_policed_reg),
    .bytes_valid_reg(bytes_valid_reg),
    .bytes_index_reg(bytes_index_reg),
    .bytes_len_reg  (bytes_len_reg),
    .take_valid     (take_valid),
    .pick_address   (pick_address),
    .pick_pending   (pick_pending),
    .issue_read     (issue_read),
    .issue_init     (issue_init),
    .issue_sweep    (issue_sweep),
    .read_valid     (read_valid),
    .read_done      (read_done),
    .read_written   (read_written),
    .init_reg       (init_reg)
);
