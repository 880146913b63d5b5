// Assertions bound into the supervision op merge and every supervision receiver.
`include "crs_defs.vh"

module crs_sup_op_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  a_valid,
    input logic                  a_ready,
    input logic [`CRS_SUP_W-1:0] a_data,
    input logic                  b_valid,
    input logic                  b_ready,
    input logic [`CRS_SUP_W-1:0] b_data,
    input logic                  m_valid,
    input logic                  m_ready,
    input logic [`CRS_SUP_W-1:0] m_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES
  a_out_stable :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

  a_a_stable :
  assert property (a_valid && !a_ready |=> a_valid && $stable(a_data));

  a_b_stable :
  assert property (b_valid && !b_ready |=> b_valid && $stable(b_data));

  a_one_taken :
  assert property (!(a_ready && b_ready));

  a_ready_needs_valid :
  assert property ((a_ready |-> a_valid) and(b_ready |-> b_valid));

  // Each op taken from A or B leaves exactly once and in the order taken.
  logic [`CRS_SUP_W-1:0] model_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (m_valid && m_ready) void'(model_q.pop_front());
      if (a_valid && a_ready) model_q.push_back(a_data);
      if (b_valid && b_ready) model_q.push_back(b_data);
    end
  end

  a_order :
  assert property (m_valid |-> model_q.size() != 0 && m_data == model_q[0]);

  a_depth :
  assert property (model_q.size() <= 1);

  // Both ports wait at most one op of the other port.
  logic [1:0] a_waits_q;
  logic [1:0] b_waits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_waits_q <= 2'd0;
      b_waits_q <= 2'd0;
    end else begin
      a_waits_q <= (!a_valid || a_ready) ? 2'd0 : a_waits_q + 2'(b_valid && b_ready);
      b_waits_q <= (!b_valid || b_ready) ? 2'd0 : b_waits_q + 2'(a_valid && a_ready);
    end
  end

  a_fair :
  assert property (a_waits_q <= 2'd1 && b_waits_q <= 2'd1);

  // The lookup takes the op within the bound that keeps the receiver queues from filling.
  localparam int ISSUE_WAIT_MAX = 66;
  int issue_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_valid || m_ready) issue_wait_q <= 0;
    else issue_wait_q <= issue_wait_q + 1;
  end

  a_issue_wait :
  assert property (issue_wait_q < ISSUE_WAIT_MAX);

endmodule

module crs_sup_rx_checker (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic push,
    input logic queue_ready,
    input logic sup_op_valid,
    input logic sup_op_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No op is dropped at a full queue.
  a_queue_room :
  assert property (push |-> queue_ready);

  // An op leaves the queue well before the next supervision frame on the same port can end.
  localparam longint QUEUE_WAIT_MAX = 160;
  longint cycle_q;
  longint pushed_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= 0;
      pushed_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (sup_op_valid && sup_op_ready) void'(pushed_q.pop_front());
      if (push && queue_ready) pushed_q.push_back(cycle_q);
    end
  end

  a_queue_wait :
  assert property (pushed_q.size() == 0 || cycle_q - pushed_q[0] < QUEUE_WAIT_MAX);

  // The tap follows the ingress, which takes nothing in reset.
  a_no_beat_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !(s_tvalid && s_tready));

endmodule

bind crs_sup_rx_merge crs_sup_op_checker u_sup_op_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .a_valid(a_valid),
    .a_ready(a_ready),
    .a_data (a_data),
    .b_valid(b_valid),
    .b_ready(b_ready),
    .b_data (b_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind crs_sup_rx crs_sup_rx_checker u_sup_rx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tvalid    (s_tvalid),
    .s_tready    (s_tready),
    .push        (push),
    .queue_ready (queue_ready),
    .sup_op_valid(sup_op_valid),
    .sup_op_ready(sup_op_ready)
);
