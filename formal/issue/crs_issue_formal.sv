// Formal harness that bounds the op issue waits of the lookup arbiter under the port environment.
`include "crs_defs.vh"

module crs_issue_formal (
    input logic clk,
    input logic [`CRS_NPORTS-1:0] header_in,  // header push, at the byte 23 beat
    input logic [`CRS_NPORTS-1:0] eof_in,  // end push, in the cycle after the last beat
    input logic [`CRS_NPORTS-1:0] results_in,  // decision and admission results all in
    input logic node_room,
    input logic proxy_room,
    input logic tbl_in,
    input logic [1:0] sup_in,  // supervision op push, ring A and ring B
    input logic [`CRS_NPORTS-1:0] start_eof,  // port in a frame whose header op issued before reset
    input logic [`CRS_NPORTS-1:0] start_admitted,
    input logic [5:0] start_issued[`CRS_NPORTS]
);

  localparam int NPORTS = `CRS_NPORTS;
  localparam int AGE_W = 6;  // port ages, saturating
  localparam logic [AGE_W-1:0] AGE_TOP = '1;
  localparam int SUP_AGE_W = 8;
  localparam logic [SUP_AGE_W-1:0] SUP_AGE_TOP = '1;

  // Issue bounds under proof
  localparam int HEADER_ISSUE_MAX = 40;
  localparam int EOF_ISSUE_MAX = 58;
  localparam int ISSUE_WAIT_MAX = 66;

  // Port environment
  localparam int BODY_MIN = 37;  // byte 23 to byte 59 at one byte per cycle, plus one
  localparam int GAP_MIN = 23;  // bytes 0 to 22 of the next frame
  localparam int SUP_GAP_MIN = 224;  // 60 bytes and 24 byte times at 3/8 byte per cycle
  localparam int ADMIT_MAX = 16;  // header issue to the last admission result
  localparam int ROOM_LOW_MAX = 8;  // write buffer without room

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ARBITER
  logic [NPORTS-1:0] op_valid;
  logic [NPORTS-1:0] op_eof;
  logic [NPORTS-1:0] header_allow;
  logic [NPORTS-1:0] eof_allow;
  logic [NPORTS-1:0] grant;
  logic [       1:0] side_valid;
  logic [       1:0] side_grant;
  logic              idle_slot;

  assign header_allow[`CRS_PORT_A] = 1'b1;
  assign header_allow[`CRS_PORT_B] = 1'b1;
  assign header_allow[`CRS_PORT_INTER] = proxy_room;
  assign header_allow[`CRS_PORT_HOST] = 1'b1;
  assign eof_allow[`CRS_PORT_A] = node_room;
  assign eof_allow[`CRS_PORT_B] = node_room;
  assign eof_allow[`CRS_PORT_INTER] = proxy_room;
  assign eof_allow[`CRS_PORT_HOST] = 1'b1;

  crs_lookup_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (1'b1),
      .op_valid    (op_valid),
      .op_eof      (op_eof),
      .header_allow(header_allow),
      .eof_allow   (eof_allow),
      .side_valid  (side_valid),
      .side_allow  ({1'b1, node_room}),
      .grant       (grant),
      .side_grant  (side_grant),
      .idle_slot   (idle_slot)
  );

  // The arbiter grants from the requests of the cycle before, so every grant must still find its
  // op presented.
  always_comb begin
    if (rst_n) begin
      a_grant_presented : assert ((grant & ~op_valid) == '0);
      a_side_grant_presented : assert ((side_grant & ~side_valid) == '0);
    end
  end

  // SUPERVISION OPS
  logic [           1:0] sup_valid;
  logic [           1:0] sup_ready;
  logic [           1:0] sup_room;
  logic [`CRS_SUP_W-1:0] sup_data    [2];
  logic [`CRS_SUP_W-1:0] merged_data;

  for (genvar r = 0; r < 2; r++) begin : g_queue
    crs_fifo #(
        .DEPTH(2),
        .WIDTH(`CRS_SUP_W)
    ) u_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(sup_in[r]),
        .s_ready(sup_room[r]),
        .s_data ('0),
        .m_valid(sup_valid[r]),
        .m_ready(sup_ready[r]),
        .m_data (sup_data[r])
    );
  end

  crs_sup_rx_merge u_merge (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_valid(sup_valid[0]),
      .a_ready(sup_ready[0]),
      .a_data (sup_data[0]),
      .b_valid(sup_valid[1]),
      .b_ready(sup_ready[1]),
      .b_data (sup_data[1]),
      .m_valid(side_valid[0]),
      .m_ready(side_grant[0]),
      .m_data (merged_data)
  );

  // TABLE READ
  // The register slave raises one read and holds it until it is taken.
  logic tbl_pending_q;

  assign side_valid[1] = tbl_pending_q || tbl_in;

  always_ff @(posedge clk) begin
    if (!rst_n) tbl_pending_q <= 1'b0;
    else tbl_pending_q <= side_valid[1] && !side_grant[1];
  end

  // INGRESS OP QUEUES
  // Kinds alternate, so a queue is its count, the kind at its head and the age of every entry.
  logic [       2:0] count_q   [NPORTS];
  logic              head_eof_q[NPORTS];
  logic              next_eof_q[NPORTS];
  logic [ AGE_W-1:0] age_q     [NPORTS]                                        [4];
  logic [ AGE_W-1:0] since_q   [NPORTS];  // cycles since the last push
  logic [ AGE_W-1:0] issued_q  [NPORTS];  // cycles since the last header issue
  logic              admitted_q[NPORTS];
  logic [NPORTS-1:0] push;
  logic [NPORTS-1:0] eof_ready;

  for (genvar p = 0; p < NPORTS; p++) begin : g_port
    assign push[p] = header_in[p] || eof_in[p];
    assign eof_ready[p] = admitted_q[p] || results_in[p] || issued_q[p] >= ADMIT_MAX;
    assign op_valid[p] = count_q[p] != 0 && (!head_eof_q[p] || eof_ready[p]);
    assign op_eof[p] = head_eof_q[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[p]    <= '0;
        head_eof_q[p] <= start_eof[p];
        next_eof_q[p] <= start_eof[p];
        since_q[p]    <= AGE_TOP;
        issued_q[p]   <= start_issued[p];
        admitted_q[p] <= start_admitted[p];
        for (int i = 0; i < 4; i++) age_q[p][i] <= '0;
      end else begin
        count_q[p] <= count_q[p] + 3'(push[p]) - 3'(grant[p]);
        if (push[p]) next_eof_q[p] <= !next_eof_q[p];
        if (grant[p] || count_q[p] == 0)
          head_eof_q[p] <= (count_q[p] == 0) ? next_eof_q[p] : !head_eof_q[p];
        since_q[p] <= push[p] ? AGE_W'(1) : (since_q[p] == AGE_TOP ? AGE_TOP : since_q[p] + 1'b1);

        if (grant[p] && !head_eof_q[p]) begin
          issued_q[p]   <= AGE_W'(1);
          admitted_q[p] <= 1'b0;
        end else begin
          if (issued_q[p] != AGE_TOP) issued_q[p] <= issued_q[p] + 1'b1;
          if (results_in[p]) admitted_q[p] <= 1'b1;
        end

        // Entries shift down on a grant, and a push fills the first free entry.
        for (int i = 0; i < 4; i++) begin
          logic [AGE_W-1:0] aged;
          aged = (i + int'(grant[p]) < 4) ? age_q[p][i+int'(grant[p])] : '0;
          if (aged != '0 && aged != AGE_TOP) aged = aged + 1'b1;
          if (push[p] && i == int'(count_q[p]) - int'(grant[p])) aged = AGE_W'(1);
          age_q[p][i] <= aged;
        end
      end
    end

    // Port environment
    always_comb begin
      if (!rst_n) assume (!push[p]);
      assume (!(header_in[p] && eof_in[p]));
      if (header_in[p]) assume (!next_eof_q[p] && count_q[p] <= 3'd2 && since_q[p] >= GAP_MIN);
      if (eof_in[p]) assume (next_eof_q[p] && since_q[p] >= BODY_MIN);
    end

    // Issue waits
    always_comb begin
      if (rst_n && count_q[p] != 0) begin
`ifdef CHECK_HEADER
        if (!head_eof_q[p]) a_header_issue : assert (age_q[p][0] <= HEADER_ISSUE_MAX);
`endif
`ifdef CHECK_EOF
        if (head_eof_q[p]) a_eof_issue : assert (age_q[p][0] <= EOF_ISSUE_MAX);
`endif
      end
    end
  end

  // WRITE BUFFER ROOM
  // A buffer fills only from ops that post, so room falls only after such a grant, returns within
  // ROOM_LOW_MAX cycles and stays until the next one.
  logic       node_post;
  logic       proxy_post;
  logic       node_room_q;
  logic       proxy_room_q;
  logic       node_armed_q;
  logic       proxy_armed_q;
  logic [3:0] node_low_q;
  logic [3:0] proxy_low_q;

  assign node_post = (grant[`CRS_PORT_A] && op_eof[`CRS_PORT_A]) ||
      (grant[`CRS_PORT_B] && op_eof[`CRS_PORT_B]) || side_grant[0];
  assign proxy_post = grant[`CRS_PORT_INTER];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_room_q   <= 1'b1;
      proxy_room_q  <= 1'b1;
      node_armed_q  <= 1'b0;
      proxy_armed_q <= 1'b0;
      node_low_q    <= '0;
      proxy_low_q   <= '0;
    end else begin
      node_room_q   <= node_room;
      proxy_room_q  <= proxy_room;
      node_armed_q  <= node_post || (node_armed_q && !(node_room && !node_room_q));
      proxy_armed_q <= proxy_post || (proxy_armed_q && !(proxy_room && !proxy_room_q));
      node_low_q    <= node_room ? 4'd0 : node_low_q + 1'b1;
      proxy_low_q   <= proxy_room ? 4'd0 : proxy_low_q + 1'b1;
    end
  end

  always_comb begin
    if (!rst_n) assume (node_room && proxy_room);
    if (node_room_q && !node_room) assume (node_armed_q);
    if (proxy_room_q && !proxy_room) assume (proxy_armed_q);
    assume (node_low_q < ROOM_LOW_MAX);
    assume (proxy_low_q < ROOM_LOW_MAX);
  end

  // SUPERVISION ENVIRONMENT AND ISSUE WAIT
  logic [SUP_AGE_W-1:0] sup_since_q  [2];
  logic [          6:0] issue_wait_q;

  for (genvar r = 0; r < 2; r++) begin : g_sup
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sup_since_q[r] <= SUP_AGE_TOP;
      end else begin
        sup_since_q[r] <= sup_in[r] ? SUP_AGE_W'(1) :
            (sup_since_q[r] == SUP_AGE_TOP ? SUP_AGE_TOP : sup_since_q[r] + 1'b1);
      end
    end

    always_comb begin
      if (!rst_n) assume (!sup_in[r]);
      if (sup_in[r]) assume (sup_since_q[r] >= SUP_GAP_MIN);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !side_valid[0] || side_grant[0]) issue_wait_q <= '0;
    else issue_wait_q <= issue_wait_q + 1'b1;
  end

`ifdef CHECK_SUP
  always_comb begin
    if (rst_n) a_issue_wait : assert (issue_wait_q < ISSUE_WAIT_MAX);
  end
`endif

endmodule
