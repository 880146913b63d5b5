// Issue arbiter of the lookup engine, one op every other cycle at most.
`include "crs_defs.vh"

module crs_lookup_arb (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   enable,
    input  wire [`CRS_NPORTS-1:0] op_valid,
    input  wire [`CRS_NPORTS-1:0] op_eof,        // presented op is an end-of-frame op
    input  wire [`CRS_NPORTS-1:0] header_allow,
    input  wire [`CRS_NPORTS-1:0] eof_allow,
    input  wire [            1:0] side_valid,    // supervision op, table read
    input  wire [            1:0] side_allow,
    output reg  [`CRS_NPORTS-1:0] grant,
    output reg  [            1:0] side_grant,
    output wire                   idle_slot      // open slot that no op takes
);

  localparam NPORTS = `CRS_NPORTS;
  localparam FAST_PORTS = 3;  // ring A, ring B, interlink
  localparam LATE_N = NPORTS + 2;  // end-of-frame ops, then the supervision op and the table read

  reg  [    LATE_N-1:0] late_last_reg;  // one-hot, last grant at end-of-frame priority
  reg  [FAST_PORTS-1:0] fast_last_reg;  // one-hot, last ring or interlink header grant
  reg                   issued_reg;
  reg  [    NPORTS-1:0] op_valid_reg;
  reg  [    NPORTS-1:0] op_eof_reg;
  reg  [           1:0] side_valid_reg;

  // Requests are taken one cycle late, so no path runs from a requester's valid to its ready.
  // Every requester holds its op until it is taken, and the cycle after a grant is never open, so
  // a sampled request is still presented when it is granted.
  wire                  open = enable && !issued_reg;
  wire [    NPORTS-1:0] op_allow = (op_eof_reg & eof_allow) | (~op_eof_reg & header_allow);
  wire [    NPORTS-1:0] ready = op_valid_reg & op_allow;
  wire [    NPORTS-1:0] header_ready = ready & ~op_eof_reg;
  wire [    LATE_N-1:0] late_ready = {side_valid_reg & side_allow, ready & op_eof_reg};

  // Round robin starts just after the last grant.
  function [LATE_N-1:0] rotate_pick;
    input [LATE_N-1:0] request;
    input [LATE_N-1:0] last;
    input integer count;
    integer step;
    integer index;
    integer start;
    begin
      rotate_pick = {LATE_N{1'b0}};
      start = 0;
      for (index = 0; index < count; index = index + 1) if (last[index]) start = index + 1;
      for (step = count - 1; step >= 0; step = step - 1) begin
        index = start + step;
        if (index >= count) index = index - count;
        if (request[index]) begin
          rotate_pick = {LATE_N{1'b0}};
          rotate_pick[index] = 1'b1;
        end
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the three fast ports can be picked
  wire [LATE_N-1:0] fast_pick = rotate_pick(
      {
        {(LATE_N - FAST_PORTS) {1'b0}}, header_ready[FAST_PORTS-1:0]
      },
      {
        {(LATE_N - FAST_PORTS) {1'b0}}, fast_last_reg
      },
      FAST_PORTS
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LATE_N-1:0] late_pick = rotate_pick(late_ready, late_last_reg, LATE_N);

  always @(*) begin
    grant      = {NPORTS{1'b0}};
    side_grant = 2'b00;
    if (open) begin
      if (|header_ready[FAST_PORTS-1:0]) grant = fast_pick[NPORTS-1:0];
      else if (header_ready[`CRS_PORT_HOST]) grant[`CRS_PORT_HOST] = 1'b1;
      else {side_grant, grant} = late_pick;
    end
  end

  // An idle slot counts as issued, so the tables and the history can use it
  // without meeting an op in the next cycle. A request raised in an open cycle
  // is seen in the next one and waits for the open slot after it.
  assign idle_slot = open && !(|grant) && !(|side_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg     <= 1'b0;
      op_valid_reg   <= {NPORTS{1'b0}};
      op_eof_reg     <= {NPORTS{1'b0}};
      side_valid_reg <= 2'b00;
      fast_last_reg  <= {FAST_PORTS{1'b0}};
      late_last_reg  <= {LATE_N{1'b0}};
    end else begin
      issued_reg     <= open;
      op_valid_reg   <= op_valid;
      op_eof_reg     <= op_eof;
      side_valid_reg <= side_valid;
      if (|(grant[FAST_PORTS-1:0] & header_ready[FAST_PORTS-1:0]))
        fast_last_reg <= grant[FAST_PORTS-1:0];
      if (|({side_grant, grant} & late_ready)) late_last_reg <= {side_grant, grant};
    end
  end

endmodule
