// Assertions bound into crs_xbar.
`include "crs_defs.vh"

module crs_xbar_checker (
    input logic                               clk,
    input logic                               rst_n,
    input logic [           `CRS_PHASE_W-1:0] phase,
    input logic [            `CRS_NPORTS-1:0] in_valid,
    input logic [  `CRS_NPORTS*`CRS_XW_W-1:0] in_data,
    input logic [            `CRS_NPORTS-1:0] out_valid,
    input logic [  `CRS_NPORTS*`CRS_XW_W-1:0] out_data,
    input logic [`CRS_NPORTS*`CRS_PORT_W-1:0] out_src
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PREVIOUS CYCLE
  logic                             started_q;
  logic [         `CRS_PHASE_W-1:0] phase_q;
  logic [          `CRS_NPORTS-1:0] in_valid_q;
  logic [`CRS_NPORTS*`CRS_XW_W-1:0] in_data_q;

  always_ff @(posedge clk) begin
    started_q  <= rst_n;
    phase_q    <= phase;
    in_valid_q <= in_valid;
    in_data_q  <= in_data;
  end

  a_phase_steps :
  assert property (started_q |-> phase == phase_q + 1'b1);

  // An input never presents a word in the cycle it faces itself.
  a_no_self_word :
  assert property (phase == 0 |-> in_valid == '0);

  // Every presented word reaches exactly its calendar output one cycle later, unchanged.
  for (genvar out = 0; out < `CRS_NPORTS; out++) begin : g_out
    logic [`CRS_PORT_W-1:0] source;
    assign source = `CRS_PORT_W'(out) - phase_q;

    a_out_src :
    assert property (started_q |-> out_src[out*`CRS_PORT_W+:`CRS_PORT_W] == source);

    a_out_valid :
    assert property (started_q |-> out_valid[out] == (in_valid_q[source] && phase_q != 0));

    a_out_data :
    assert property (started_q && out_valid[out] |->
        out_data[out*`CRS_XW_W+:`CRS_XW_W] == in_data_q[source*`CRS_XW_W+:`CRS_XW_W]);
  end

  // Two inputs never target one output in the same cycle.
  for (genvar out = 0; out < `CRS_NPORTS; out++) begin : g_single
    logic [`CRS_NPORTS-1:0] senders;
    for (genvar in = 0; in < `CRS_NPORTS; in++) begin : g_in
      assign senders[in] = in_valid[in] && (`CRS_PORT_W'(in) + phase == `CRS_PORT_W'(out));
    end

    a_one_word :
    assert property ($countones(senders) <= 1);
  end

endmodule

bind crs_xbar crs_xbar_checker u_xbar_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .phase    (phase),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_src  (out_src)
);
