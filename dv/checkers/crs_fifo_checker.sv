// Assertions bound into every crs_fifo instance.
module crs_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OCCUPANCY MODEL
  int level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= 0;
    end else begin
      level_q <= level_q + int'(s_valid && s_ready) - int'(m_valid && m_ready);
    end
  end

  a_level_bound :
  assert property (level_q >= 0 && level_q <= DEPTH);

  a_valid_level :
  assert property (m_valid == (level_q != 0));

  a_ready_level :
  assert property (s_ready == (level_q != DEPTH));

  // An offered word stays until it is taken.
  a_output_stable :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

  // DATA ORDER
  logic [WIDTH-1:0] model_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (m_valid && m_ready) begin
        void'(model_q.pop_front());
      end
      if (s_valid && s_ready) begin
        model_q.push_back(s_data);
      end
    end
  end

  a_order :
  assert property (m_valid |-> model_q.size() != 0 && m_data == model_q[0]);

endmodule

bind crs_fifo crs_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
