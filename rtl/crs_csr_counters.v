// Event and rule counters in one RAM macro, merged from small pending counts in flops.
`include "crs_defs.vh"

module crs_csr_counters (
    input  wire                       clk,
    input  wire                       rst_n,
    // Event lines without a counter are left unconnected inside.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `CRS_EV_N-1:0] event_pulse,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       hit_valid,
    input  wire [    `CRS_RULE_W-1:0] hit_index,
    input  wire                       hit_policed,
    input  wire                       bytes_valid,
    input  wire [    `CRS_RULE_W-1:0] bytes_index,
    input  wire [     `CRS_LEN_W-1:0] bytes_len,
    input  wire                       read_valid,
    input  wire [`CRS_CNT_ADDR_W-1:0] read_address,
    output wire                       read_done,
    output wire [               31:0] read_value,
    output wire                       policed_event
);

  localparam EV_N = `CRS_EV_N;
  localparam RULES = `CRS_RULES;
  localparam RULE_W = `CRS_RULE_W;
  localparam LEN_W = `CRS_LEN_W;
  localparam ADDR_W = `CRS_CNT_ADDR_W;
  localparam WORDS = 1 << ADDR_W;
  localparam EVENT_WORDS = `CRS_CNT_RULE_BASE;

  // PENDING COUNT WIDTHS
  // Every word is merged at least once in 484 cycles. An event line can pulse every cycle, a rule
  // hit or byte update comes at most every other cycle, and one frame adds at most 4,095 bytes.
  localparam EVENT_PEND_W = 9;
  localparam HIT_PEND_W = 8;
  localparam BYTES_PEND_W = 20;
  localparam PEND_W = BYTES_PEND_W;

  // SWEEP ORDER
  localparam integer GLOBAL_LAST_N = `CRS_EV_GLOBAL_BASE + `CRS_GEV_W - 1;
  localparam [ADDR_W-1:0] OUTPUT_FIRST = `CRS_EV_OUT_BASE(0);
  localparam [ADDR_W-1:0] GLOBAL_FIRST = `CRS_EV_GLOBAL_BASE;
  localparam [ADDR_W-1:0] GLOBAL_LAST = GLOBAL_LAST_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] RULE_FIRST = `CRS_CNT_RULE_BASE;
  localparam [ADDR_W-1:0] RULE_LAST = {
    RULE_FIRST[ADDR_W-1:RULE_W+2], {RULE_W{1'b1}}, `CRS_CNT_POLICED
  };
  localparam [2:0] OUTPUT_LAST_KIND = `CRS_EV_PRED_MISMATCH;
  localparam [ADDR_W-1:0] RULE_STEP = 2;  // over the unused fourth word
  localparam [ADDR_W-1:0] OUTPUT_STEP = 3;  // over indices 6 and 7

  // Indices 6 and 7 of each output block and the global indices past the lookup's slice have no
  // event, so they get no pending count and the sweep skips them.
  function event_used;
    input integer index;
    begin
      if (index < `CRS_EV_OUT_BASE(0)) begin
        event_used = 1'b1;
      end else if (index < `CRS_EV_GLOBAL_BASE) begin
        event_used = ((index - `CRS_EV_OUT_BASE(0)) % 8) <= `CRS_EV_PRED_MISMATCH;
      end else begin
        event_used = (index - `CRS_EV_GLOBAL_BASE) < `CRS_GEV_W;
      end
    end
  endfunction

  function [ADDR_W-1:0] sweep_next;
    input [ADDR_W-1:0] address;
    begin
      if (address == RULE_LAST) begin
        sweep_next = {ADDR_W{1'b0}};
      end else if (address == GLOBAL_LAST) begin
        sweep_next = RULE_FIRST;
      end else if (address[ADDR_W-1] && (address[1:0] == `CRS_CNT_POLICED)) begin
        sweep_next = address + RULE_STEP;
      end else if ((address >= OUTPUT_FIRST) && (address < GLOBAL_FIRST) &&
                   (address[2:0] == OUTPUT_LAST_KIND)) begin
        sweep_next = address + OUTPUT_STEP;
      end else begin
        sweep_next = address + 1'b1;
      end
    end
  endfunction

  // RULE EVENTS
  reg              hit_valid_reg;
  reg [RULE_W-1:0] hit_index_reg;
  reg              hit_policed_reg;
  reg              bytes_valid_reg;
  reg [RULE_W-1:0] bytes_index_reg;
  reg [ LEN_W-1:0] bytes_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_reg   <= 1'b0;
      hit_index_reg   <= {RULE_W{1'b0}};
      hit_policed_reg <= 1'b0;
      bytes_valid_reg <= 1'b0;
      bytes_index_reg <= {RULE_W{1'b0}};
      bytes_len_reg   <= {LEN_W{1'b0}};
    end else begin
      hit_valid_reg   <= hit_valid;
      hit_index_reg   <= hit_index;
      hit_policed_reg <= hit_valid && hit_policed;
      bytes_valid_reg <= bytes_valid;
      bytes_index_reg <= bytes_index;
      bytes_len_reg   <= bytes_len;
    end
  end

  assign policed_event = hit_policed_reg;

  // ENGINE
  // A sweep op takes two cycles: the RAM read with the pending count moved aside, then the sum
  // written back. A register read takes one RAM read and adds the pending count in the next cycle
  // without changing it, while the next op already starts. The first pass after reset writes the
  // pending counts over the unreset RAM one word a cycle.
  reg               init_reg;
  reg  [ADDR_W-1:0] sweep_address_reg;
  reg               merge_phase_reg;
  reg               answer_phase_reg;
  reg               answer_written_reg;  // the read word was written, so the answer adds it
  reg  [ADDR_W-1:0] op_address_reg;
  reg  [PEND_W-1:0] op_pending_reg;
  reg  [PEND_W-1:0] pick_pending;
  wire              read_written;
  wire              issue_read;
  wire              issue_init;
  wire              issue_sweep;
  wire              take_valid;
  wire [ADDR_W-1:0] pick_address;
  wire [ WORDS-1:0] take_word;
  wire [      31:0] ram_rdata;
  wire [      31:0] merged;

  assign read_written = !init_reg || (read_address < sweep_address_reg);
  assign issue_read = !merge_phase_reg && !answer_phase_reg && read_valid;
  assign issue_init = !merge_phase_reg && !issue_read && init_reg;
  assign issue_sweep = !merge_phase_reg && !issue_read && !init_reg;
  assign pick_address = issue_read ? read_address : sweep_address_reg;
  assign take_valid = issue_init || issue_sweep;
  assign take_word = {{(WORDS - 1) {1'b0}}, take_valid} << pick_address;
  assign merged = ram_rdata + {{(32 - PEND_W) {1'b0}}, op_pending_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      init_reg           <= 1'b1;
      sweep_address_reg  <= {ADDR_W{1'b0}};
      merge_phase_reg    <= 1'b0;
      answer_phase_reg   <= 1'b0;
      answer_written_reg <= 1'b0;
    end else begin
      merge_phase_reg  <= issue_sweep;
      answer_phase_reg <= issue_read;
      if (issue_read) answer_written_reg <= read_written;
      if (take_valid) sweep_address_reg <= sweep_next(sweep_address_reg);
      if (issue_init && (sweep_address_reg == RULE_LAST)) init_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_read || issue_sweep) begin
      op_address_reg <= pick_address;
      op_pending_reg <= pick_pending;
    end
  end

  assign read_done  = answer_phase_reg;
  assign read_value = answer_written_reg ? merged : {{(32 - PEND_W) {1'b0}}, op_pending_reg};

  // COUNTER RAM
  wire              ram_ce = take_valid || (issue_read && read_written) || merge_phase_reg;
  wire              ram_we = issue_init || merge_phase_reg;
  wire [ADDR_W-1:0] ram_address = merge_phase_reg ? op_address_reg : pick_address;
  wire [      31:0] ram_wdata = merge_phase_reg ? merged : {{(32 - PEND_W) {1'b0}}, pick_pending};

  crs_ram_sp #(
      .DEPTH      (WORDS),
      .WIDTH      (32),
      .FORCE_MACRO(1)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // EVENT PENDING COUNTS
  wire [EVENT_PEND_W-1:0] event_pending[0:EVENT_WORDS-1];

  genvar number;
  generate
    for (number = 0; number < EVENT_WORDS; number = number + 1) begin : g_event
      if (number < EV_N && event_used(number)) begin : g_used
        reg [EVENT_PEND_W-1:0] pending_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            pending_reg <= {EVENT_PEND_W{1'b0}};
          end else if (take_word[number]) begin
            pending_reg <= {{(EVENT_PEND_W - 1) {1'b0}}, event_pulse[number]};
          end else if (event_pulse[number]) begin
            pending_reg <= pending_reg + 1'b1;
          end
        end

        assign event_pending[number] = pending_reg;
      end else begin : g_unused
        assign event_pending[number] = {EVENT_PEND_W{1'b0}};
      end
    end
  endgenerate

  // RULE PENDING COUNTS
  // Byte updates share one adder, because at most one comes per cycle.
  wire [RULES-1:0] hit_rule = {{(RULES - 1) {1'b0}}, hit_valid_reg} << hit_index_reg;
  wire [RULES-1:0] policed_rule = {{(RULES - 1) {1'b0}}, hit_policed_reg} << hit_index_reg;
  wire [RULES-1:0] bytes_rule = {{(RULES - 1) {1'b0}}, bytes_valid_reg} << bytes_index_reg;
  wire [BYTES_PEND_W-1:0] bytes_add = {{(BYTES_PEND_W - LEN_W) {1'b0}}, bytes_len_reg};
  wire [HIT_PEND_W-1:0] frames_pending[0:RULES-1];
  wire [HIT_PEND_W-1:0] policed_pending[0:RULES-1];
  wire [BYTES_PEND_W-1:0] bytes_pending[0:RULES-1];
  wire [BYTES_PEND_W-1:0] bytes_sum = bytes_pending[bytes_index_reg] + bytes_add;

  genvar rule;
  generate
    for (rule = 0; rule < RULES; rule = rule + 1) begin : g_rule
      localparam integer BASE_N = `CRS_CNT_RULE_BASE + 4 * rule;
      localparam [ADDR_W-1:0] BASE = BASE_N[ADDR_W-1:0];
      reg [  HIT_PEND_W-1:0] frames_reg;
      reg [  HIT_PEND_W-1:0] policed_reg;
      reg [BYTES_PEND_W-1:0] bytes_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          frames_reg  <= {HIT_PEND_W{1'b0}};
          policed_reg <= {HIT_PEND_W{1'b0}};
          bytes_reg   <= {BYTES_PEND_W{1'b0}};
        end else begin
          if (take_word[{BASE[ADDR_W-1:2], `CRS_CNT_FRAMES}]) begin
            frames_reg <= {{(HIT_PEND_W - 1) {1'b0}}, hit_rule[rule]};
          end else if (hit_rule[rule]) begin
            frames_reg <= frames_reg + 1'b1;
          end

          if (take_word[{BASE[ADDR_W-1:2], `CRS_CNT_POLICED}]) begin
            policed_reg <= {{(HIT_PEND_W - 1) {1'b0}}, policed_rule[rule]};
          end else if (policed_rule[rule]) begin
            policed_reg <= policed_reg + 1'b1;
          end

          if (take_word[{BASE[ADDR_W-1:2], `CRS_CNT_BYTES}]) begin
            bytes_reg <= bytes_rule[rule] ? bytes_add : {BYTES_PEND_W{1'b0}};
          end else if (bytes_rule[rule]) begin
            bytes_reg <= bytes_sum;
          end
        end
      end

      assign frames_pending[rule]  = frames_reg;
      assign policed_pending[rule] = policed_reg;
      assign bytes_pending[rule]   = bytes_reg;
    end
  endgenerate

  // PENDING SELECT
  wire [RULE_W-1:0] pick_rule = pick_address[RULE_W+1:2];

  always @* begin
    pick_pending = {PEND_W{1'b0}};
    if (!pick_address[ADDR_W-1]) begin
      pick_pending[EVENT_PEND_W-1:0] = event_pending[pick_address[ADDR_W-2:0]];
    end else begin
      case (pick_address[1:0])
        `CRS_CNT_FRAMES: pick_pending[HIT_PEND_W-1:0] = frames_pending[pick_rule];
        `CRS_CNT_BYTES: pick_pending = bytes_pending[pick_rule];
        default: pick_pending[HIT_PEND_W-1:0] = policed_pending[pick_rule];
      endcase
    end
  end

endmodule
