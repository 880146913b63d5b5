// Shows that a record's held flag is written after every reset before it is read.
`include "crs_defs.vh"

module held_check (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tick,
    input logic [               15:0] forget,
    input logic                       req_valid,
    input logic [    `CRS_HOPK_W-1:0] req_kind,
    input logic [    `CRS_PORT_W-1:0] req_port,
    input logic [               47:0] req_mac,
    input logic [               15:0] req_seq,
    input logic [     `CRS_DIR_W-1:0] req_dirs,
    input logic                       req_read,
    input logic [`CRS_TBL_SLOT_W-1:0] req_slot
);

  crs_history #(
      .ROWS(4),
      .ROW_W(2),
      .STASH(2),
      .MAP_LOG(3)
  ) u_history (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .cfg_hist_forget(forget),
      .init_done      (),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_port       (req_port),
      .req_mac        (req_mac),
      .req_seq        (req_seq),
      .req_dirs       (req_dirs),
      .req_read       (req_read),
      .req_slot       (req_slot),
      .rsp_valid      (),
      .rsp_dup        (),
      .rsp_behind     (),
      .ev_behind      (),
      .ev_stash_ovf   (),
      .ev_twin_loss   (),
      .stash_fill     (),
      .read_valid     (),
      .read_live      (),
      .read_mac       (),
      .read_base      (),
      .read_age       (),
      .read_maps      ()
  );

  // The first cycle is a reset, so no state is taken from before it.
  logic       started = 1'b0;
  logic [1:0] written;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) written <= 2'b00;
    else if (u_history.u_modify.test) written[u_history.u_modify.port] <= 1'b1;
  end

  // The flag is read only by a commit or clear that found its port's record, and a record is
  // opened only by a header test, which writes the flag as well.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      assert (!u_history.u_modify.rec_valid_reg[0] || written[0]);
      assert (!u_history.u_modify.rec_valid_reg[1] || written[1]);
      assert (!u_history.u_modify.s4_own_reg || !u_history.s4_valid_reg ||
              written[u_history.u_modify.port]);
      assert (!((u_history.u_modify.commit || u_history.u_modify.clear) &&
                u_history.u_modify.s4_own_reg) || written[u_history.u_modify.port]);
    end
  end

endmodule
