// Assertions on the classifier, the policers and their frame records, bound into crs_lookup.
`include "crs_defs.vh"

module crs_classifier_checker (
    input logic                   clk,
    input logic                   rst_n,
    // classifier
    input logic [ `CRS_RULES-1:0] match,
    input logic                   hit,
    input logic [`CRS_RULE_W-1:0] hit_index,
    input logic [ `CRS_ACT_W-1:0] action,
    input logic                   police_ok,
    input logic                   rule_wr_valid,
    input logic                   act_wr_valid,
    input logic                   debit_valid,
    // lookup
    input logic                   st4_decide,
    input logic                   st4_skip_dup,
    input logic                   st4_drop,
    input logic [ `CRS_DIR_W-1:0] hist_req_dirs,
    input logic                   st6_valid,
    input logic [`CRS_PORT_W-1:0] st6_port,
    input logic                   eof5_valid,
    input logic [`CRS_NPORTS-1:0] rec_count,
    input logic [`CRS_NPORTS-1:0] rec_debit,
    input logic [`CRS_NPORTS-1:0] dec_valid,
    input logic [`CRS_NPORTS-1:0] dec_mask,
    input logic [ `CRS_RSN_W-1:0] dec_reason,
    input logic [`CRS_NPORTS-1:0] ev_cls_drop,
    input logic                   rule_hit_valid,
    input logic                   rule_hit_policed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PRIORITY PICK
  logic [`CRS_RULES-1:0] match_q;

  always_ff @(posedge clk) match_q <= match;

  a_hit_when_match :
  assert property (hit == (|match_q));

  a_lowest_index :
  assert property (hit |-> match_q[hit_index] && ((match_q & ((32'd1 << hit_index) - 1)) == 0));

  a_default_never_polices :
  assert property (!hit |-> !action[`CRS_ACT_POLICE] && !police_ok);

  a_action_follows_value :
  assert property (rule_wr_valid |=> act_wr_valid);

  // FRAME RECORDS
  a_debit_after_end :
  assert property (debit_valid |-> $past(eof5_valid));

  a_record_free_at_header :
  assert property (st6_valid |-> !rec_count[st6_port] && !rec_debit[st6_port]);

  a_skip_leaves_history :
  assert property (st4_decide && st4_skip_dup |-> hist_req_dirs == 0);

  a_drop_leaves_history :
  assert property (st4_decide && st4_drop |-> hist_req_dirs == 0);

  // EVENTS
  logic cls_reason;
  assign cls_reason = (dec_reason == `CRS_RSN_CLASSIFIER) || (dec_reason == `CRS_RSN_POLICER);

  a_cls_drop_event :
  assert property (ev_cls_drop == (cls_reason ? dec_valid : '0));

  a_cls_drop_empty :
  assert property (|ev_cls_drop |-> dec_mask == 0);

  a_policed_counted :
  assert property (rule_hit_policed |-> rule_hit_valid);

  a_policed_reason :
  assert property (rule_hit_policed |-> |dec_valid && dec_reason == `CRS_RSN_POLICER);

endmodule

bind crs_lookup crs_classifier_checker u_classifier_checker (
    .clk(clk),
    .rst_n(rst_n),
    .match(u_classify.u_classifier.match_reg),
    .hit(u_classify.u_classifier.hit),
    .hit_index(u_classify.u_classifier.hit_index),
    .action(u_classify.u_classifier.action),
    .police_ok(u_classify.u_classifier.police_ok),
    .rule_wr_valid(rule_wr_valid),
    .act_wr_valid(u_classify.u_classifier.act_wr_valid_reg),
    .debit_valid(u_classify.debit_valid_reg),
    .st4_decide(u_decision.st4_decide),
    .st4_skip_dup(cls_skip_dup),
    .st4_drop(cls_drop),
    .hist_req_dirs(hist_req_dirs),
    .st6_valid(st6_valid),
    .st6_port(st6_port),
    .eof5_valid(u_classify.eof5_valid_reg),
    .rec_count(u_classify.rec_count_reg),
    .rec_debit(u_classify.rec_debit_reg),
    .dec_valid(dec_valid),
    .dec_mask(dec_data[`CRS_DEC_MASK]),
    .dec_reason(dec_data[`CRS_DEC_REASON]),
    .ev_cls_drop(ev_cls_drop),
    .rule_hit_valid(rule_hit_valid),
    .rule_hit_policed(rule_hit_policed)
);

module crs_policer_checker #(
    parameter int LEVEL_C_W = 38,
    parameter int LEVEL_P_W = 30
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        wr_valid,
    input logic [     `CRS_RULE_W-1:0] wr_index,
    input logic [`CRS_POL_DEPTH_W-1:0] sigma     [`CRS_RULES],
    input logic [ `CRS_POL_RATE_W-1:0] rho       [`CRS_RULES],
    input logic [ `CRS_POL_RATE_W-1:0] peak      [`CRS_RULES],
    input logic [       LEVEL_C_W-1:0] level_c   [`CRS_RULES],
    input logic [       LEVEL_P_W-1:0] level_p   [`CRS_RULES],
    input logic [      `CRS_RULES-1:0] pass,
    input logic [     `CRS_RULE_W-1:0] turn,
    input logic                        fill_valid,
    input logic [     `CRS_RULE_W-1:0] fill_index
);

  localparam int FRAC_W = `CRS_POL_FRAC_W;
  localparam longint FLOOR = -(longint'(`CRS_NPORTS * `CRS_POL_PEAK_DEPTH) <<< FRAC_W);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LEVELS
  // A level never passes its depth, and never falls more than one maximum
  // frame per input below zero.
  for (genvar i = 0; i < `CRS_RULES; i++) begin : g_level
    logic signed [LEVEL_C_W-1:0] lc;
    logic signed [LEVEL_P_W-1:0] lp;
    assign lc = level_c[i];
    assign lp = level_p[i];

    a_committed_cap :
    assert property (longint'(lc) <= (longint'(sigma[i]) <<< FRAC_W));

    a_peak_cap :
    assert property (longint'(lp) <= (longint'(`CRS_POL_PEAK_DEPTH) <<< FRAC_W));

    a_committed_floor :
    assert property (longint'(lc) > FLOOR);

    a_peak_floor :
    assert property (longint'(lp) > FLOOR);

    // The stored pass flag must follow the levels.
    a_pass_flag :
    assert property (pass[i] == (lc > 0 && lp > 0));

    // The configuration bank's clock gate opens on a write only. The bank is sampled on the
    // falling edge, because Verilator's assertions sample a gated flop after its edge.
    logic [`CRS_POL_DEPTH_W+2*`CRS_POL_RATE_W-1:0] rates;
    logic [`CRS_POL_DEPTH_W+2*`CRS_POL_RATE_W-1:0] rates_q;
    logic                                          written_q;
    assign rates = {sigma[i], rho[i], peak[i]};
    always_ff @(posedge clk) written_q <= wr_valid && wr_index == i;
    always_ff @(negedge clk) rates_q <= rates;

    a_rates_held :
    assert property (@(negedge clk) !written_q |-> rates == rates_q);
  end

  // REFILL
  a_refill_order :
  assert property (fill_valid |-> fill_index == turn - 1'b1);

endmodule

bind crs_policer crs_policer_checker #(
    .LEVEL_C_W(LEVEL_C_W),
    .LEVEL_P_W(LEVEL_P_W)
) u_policer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_index(wr_index),
    .sigma(sigma),
    .rho(rho),
    .peak(peak),
    .level_c(level_c),
    .level_p(level_p),
    .pass(pass),
    .turn(turn_reg),
    .fill_valid(fill_valid_reg),
    .fill_index(fill_index_reg)
);

module crs_rule_rows_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_valid,
    input logic [`CRS_RULE_W-1:0] wr_index,
    input logic                   act_wr_valid,
    input logic [`CRS_RULE_W-1:0] act_wr_index,
    input logic [ `CRS_RULES-1:0] valid,
    input logic [ `CRS_KEY_W-1:0] value       [`CRS_RULES],
    input logic [ `CRS_KEY_W-1:0] mask        [`CRS_RULES],
    input logic [ `CRS_ACT_W-5:0] fields      [`CRS_RULES]   // action bits 12:4
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ROW GATES
  // A rule bank changes only on its own write. The banks are sampled on the falling
  // edge, because Verilator's assertions sample a gated flop after its edge.
  for (genvar r = 0; r < `CRS_RULES; r++) begin : g_rule
    logic [2*`CRS_KEY_W:0] row;
    logic [2*`CRS_KEY_W:0] row_q;
    logic [`CRS_ACT_W-5:0] row_fields;
    logic [`CRS_ACT_W-5:0] row_fields_q;
    logic                  written_q;
    logic                  act_written_q;
    assign row = {value[r], mask[r], valid[r]};
    assign row_fields = fields[r];
    always_ff @(posedge clk) begin
      written_q     <= wr_valid && wr_index == r;
      act_written_q <= act_wr_valid && act_wr_index == r;
    end
    always_ff @(negedge clk) begin
      row_q        <= row;
      row_fields_q <= row_fields;
    end

    a_row_held :
    assert property (@(negedge clk) !written_q |-> row == row_q);

    a_action_held :
    assert property (@(negedge clk) !act_written_q |-> row_fields == row_fields_q);
  end

endmodule

bind crs_classifier crs_rule_rows_checker u_rule_rows_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_index(wr_index),
    .act_wr_valid(act_wr_valid_reg),
    .act_wr_index(act_wr_index_reg),
    .valid(valid),
    .value(value),
    .mask(mask),
    .fields(fields)
);
