// Gold and gate issue arbiters side by side on the same inputs.
// The gate leaves reset with every request sample set. The lookup engine drives enable from its
// init-done flag, which is clear in every cycle after a reset cycle, so no slot is open before the
// samples are taken again.
`include "crs_defs.vh"

module arb_miter (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enable,
    input logic [`CRS_NPORTS-1:0] op_valid,
    input logic [`CRS_NPORTS-1:0] op_eof,
    input logic [`CRS_NPORTS-1:0] header_allow,
    input logic [`CRS_NPORTS-1:0] eof_allow,
    input logic [            1:0] side_valid,
    input logic [            1:0] side_allow
);

  logic [`CRS_NPORTS-1:0] grant     [2];
  logic [            1:0] side_grant[2];
  logic                   idle_slot [2];

  gold_crs_lookup_arb u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .op_valid    (op_valid),
      .op_eof      (op_eof),
      .header_allow(header_allow),
      .eof_allow   (eof_allow),
      .side_valid  (side_valid),
      .side_allow  (side_allow),
      .grant       (grant[0]),
      .side_grant  (side_grant[0]),
      .idle_slot   (idle_slot[0])
  );

  gate_crs_lookup_arb u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .op_valid    (op_valid),
      .op_eof      (op_eof),
      .header_allow(header_allow),
      .eof_allow   (eof_allow),
      .side_valid  (side_valid),
      .side_allow  (side_allow),
      .grant       (grant[1]),
      .side_grant  (side_grant[1]),
      .idle_slot   (idle_slot[1])
  );

  // ENVIRONMENT
  logic started = 1'b0;
  logic was_reset;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    was_reset <= !rst_n;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && was_reset) assume (!enable);
  end

  // PROPERTIES
  // Every register matches, except the request samples in the cycle after a reset.
  always_comb begin
    if (started) begin
      assert (u_gold.issued_reg == u_gate.issued_reg);
      assert (u_gold.op_eof_reg == u_gate.op_eof_reg);
      assert (u_gold.side_valid_reg == u_gate.side_valid_reg);
      assert (u_gold.fast_last_reg == u_gate.fast_last_reg);
      assert (u_gold.late_last_reg == u_gate.late_last_reg);
      assert (was_reset || (u_gold.op_valid_reg == u_gate.op_valid_reg));
      assert (grant[0] == grant[1]);
      assert (side_grant[0] == side_grant[1]);
      assert (idle_slot[0] == idle_slot[1]);
    end
  end

endmodule
