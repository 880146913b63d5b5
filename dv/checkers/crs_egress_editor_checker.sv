// Assertions bound into every crs_egress_editor instance.
`include "crs_defs.vh"

module crs_egress_editor_checker #(
    parameter int PORT = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_valid,
    input logic                  s_ready,
    input logic [ `CRS_QW_W-1:0] s_data,
    input logic [           7:0] m_tdata,
    input logic                  m_tvalid,
    input logic                  m_tready,
    input logic                  m_tlast,
    input logic                  m_tuser,
    input logic [           2:0] ev,
    input logic [           1:0] first_op,
    input logic [           1:0] buffer_count_reg,
    input logic                  buffer_write,
    input logic                  pop,
    input logic                  emit,
    input logic                  emit_last,
    input logic                  emit_reset_beat,
    input logic [           1:0] frame_op,
    input logic [`CRS_LEN_W-1:0] pos_step,
    input logic [           2:0] tag_index_reg,
    input logic [           2:0] state_reg,
    input logic                  head_cut,
    input logic                  words_end,
    input logic                  emit_user,
    input logic                  emit_mismatch
);

  localparam logic [1:0] OP_PASS = 2'd0;
  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam logic [2:0] ST_DATA = 3'd2;
  localparam int MIN_BYTES = int'(`CRS_MIN_FRAME_BYTES);
  localparam int TAG_BYTES = 6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // TRACKING STATE
  logic in_frame_q;
  logic reset_beat_seen_q;
  logic last_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q        <= 1'b0;
      reset_beat_seen_q <= 1'b0;
      last_beat_q       <= 1'b0;
    end else begin
      if (s_valid && s_ready) begin
        in_frame_q <= !s_data[`CRS_XW_LAST];
      end
      if (m_tvalid && m_tready) begin
        reset_beat_seen_q <= 1'b1;
      end
      last_beat_q <= m_tvalid && m_tready && m_tlast && reset_beat_seen_q;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_ready && !m_tvalid);

  // INPUT HANDSHAKE
  a_source_holds :
  assert property (s_valid && !s_ready |=> s_valid && $stable(s_data));

  a_first_opens_frame :
  assert property (s_valid |-> s_data[`CRS_XW_FIRST] == !in_frame_q);

  a_err_on_last :
  assert property (s_valid && s_data[`CRS_XW_ERR] |-> s_data[`CRS_XW_LAST]);

  a_cut_on_last_error :
  assert property (s_valid && s_data[`CRS_QW_CUT] |-> s_data[`CRS_XW_LAST] && s_data[`CRS_XW_ERR]);

  a_full_words_inside :
  assert property (s_valid && !s_data[`CRS_XW_LAST] |-> s_data[`CRS_XW_COUNT] == 2'd3);

  a_first_word_after_frame_out :
  assert property (s_valid && s_ready && s_data[`CRS_XW_FIRST] |->
                   reset_beat_seen_q && !m_tvalid && buffer_count_reg == 2'd0);

  a_insert_has_length :
  assert property (s_valid && s_data[`CRS_XW_FIRST] && first_op == OP_INSERT |->
                   s_data[`CRS_XW_PLEN] != '0);

  // OUTPUT HANDSHAKE
  a_output_holds :
  assert property (m_tvalid && !m_tready |=> m_tvalid && $stable({m_tdata, m_tlast, m_tuser}));

  a_tuser_on_last :
  assert property (m_tvalid && m_tuser |-> m_tlast);

  a_reset_beat_first :
  assert property (m_tvalid && !reset_beat_seen_q |-> m_tdata == 8'd0 && m_tlast && m_tuser);

  // WORD BUFFER
  a_buffer_bound :
  assert property (buffer_count_reg <= 2'd2);

  a_no_write_when_full :
  assert property (buffer_write |-> buffer_count_reg != 2'd2);

  a_pop_needs_word :
  assert property (pop |-> buffer_count_reg != 2'd0);

  // FRAME ENDS
  a_padded_to_minimum :
  assert property (emit && emit_last && !emit_reset_beat && frame_op != OP_PASS |->
                   pos_step >= `CRS_MIN_FRAME_BYTES);

  a_tag_complete :
  assert property (emit && emit_last && !emit_reset_beat && frame_op == OP_INSERT |->
                   tag_index_reg == 3'd6);

  // FRAMES ENDED BY THE QUEUE
  // The last byte of a marked word is sent while the output frame is still open, as its last
  // beat or ahead of padding to the minimum.
  logic marked_end;
  logic marked_open_q;

  assign marked_end = emit && pop && head_cut && words_end && (state_reg == ST_DATA);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_open_q <= 1'b0;
    end else if (emit && emit_last) begin
      marked_open_q <= 1'b0;
    end else if (marked_end) begin
      marked_open_q <= 1'b1;
    end
  end

  a_marked_end_in_error :
  assert property ((marked_end || marked_open_q) && emit && emit_last |->
                   emit_user && !emit_mismatch);

  c_marked_end :
  cover property (marked_end && emit_last);

  // FRAME LENGTHS
  // The next frame's first word is taken only after the last beat of this one, so one set of
  // counts covers the input and the output side of the frame being sent.
  logic       in_take;
  logic       out_beat;
  logic       out_last;
  int         word_bytes;
  int         in_bytes_q;
  int         out_bytes_q;
  int         predicted_q;  // at least 60, as the editor reads it
  logic       insert_q;
  logic       check_q;  // gains a tag and is no resend
  logic       ended_q;  // last word taken
  logic       err_q;
  logic       cut_q;  // ended by the queue
  logic [7:0] last_byte_q;
  int         own_bytes;  // the frame, padded to 60
  int         allowed_bytes;
  logic       ends_short;
  logic       mismatch_due;
  logic       mismatch_due_q;

  assign in_take = s_valid && s_ready;
  assign out_beat = m_tvalid && m_tready && reset_beat_seen_q;
  assign out_last = out_beat && m_tlast;
  assign word_bytes = s_data[`CRS_XW_LAST] ? int'(s_data[`CRS_XW_COUNT]) + 1 : 4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_bytes_q     <= 0;
      out_bytes_q    <= 0;
      predicted_q    <= 0;
      insert_q       <= 1'b0;
      check_q        <= 1'b0;
      ended_q        <= 1'b0;
      err_q          <= 1'b0;
      cut_q          <= 1'b0;
      last_byte_q    <= 8'd0;
      mismatch_due_q <= 1'b0;
    end else begin
      if (in_take) begin
        in_bytes_q  <= (s_data[`CRS_XW_FIRST] ? 0 : in_bytes_q) + word_bytes;
        ended_q     <= s_data[`CRS_XW_LAST];
        err_q       <= s_data[`CRS_XW_ERR];
        cut_q       <= s_data[`CRS_QW_CUT];
        last_byte_q <= 8'(s_data[`CRS_XW_DATA] >> (8 * (3 - int'(s_data[`CRS_XW_COUNT]))));
      end
      if (in_take && s_data[`CRS_XW_FIRST]) begin
        predicted_q <= (int'(s_data[`CRS_XW_PLEN]) < MIN_BYTES) ?
            MIN_BYTES : int'(s_data[`CRS_XW_PLEN]);
        insert_q <= first_op == OP_INSERT;
        check_q <= (first_op == OP_INSERT) && !s_data[`CRS_QW_RESEND];
      end
      if (out_beat) begin
        out_bytes_q <= m_tlast ? 0 : out_bytes_q + 1;
      end
      mismatch_due_q <= out_last && mismatch_due;
    end
  end

  assign own_bytes = (in_bytes_q < MIN_BYTES) ? MIN_BYTES : in_bytes_q;
  assign allowed_bytes = own_bytes + (insert_q ? TAG_BYTES : 0);
  assign ends_short = check_q && ended_q && !cut_q && (own_bytes < predicted_q);
  // A checked frame still open at its last beat was cut at its prediction. A frame that the queue
  // ended is a mismatch only when the prediction falls inside what the queue kept.
  assign mismatch_due = check_q &&
      (!ended_q || (cut_q ? own_bytes > predicted_q : own_bytes != predicted_q));

  // No frame grows past its own bytes, padded to 60, and an inserted tag.
  a_no_padding_past_frame :
  assert property (out_beat |-> out_bytes_q + 1 <= allowed_bytes);

  // A checked frame shorter than its prediction ends at its own last byte, or after padding to
  // 60 bytes, with tuser set.
  a_short_ends_at_own_byte :
  assert property (out_beat && ends_short && (out_bytes_q + 1 == own_bytes + TAG_BYTES) |->
                   m_tlast && m_tuser &&
                   m_tdata == ((in_bytes_q < MIN_BYTES) ? 8'd0 : last_byte_q));

  a_short_not_cut :
  assert property (out_last && ends_short |-> out_bytes_q + 1 == own_bytes + TAG_BYTES);

  a_mismatch_when_due :
  assert property (last_beat_q |-> ev[2] == mismatch_due_q);

  a_user_when_due :
  assert property (out_last |-> m_tuser == (mismatch_due || (ended_q && err_q)));

  c_short_own_end :
  cover property (out_last && ends_short && in_bytes_q >= MIN_BYTES);

  c_short_padded :
  cover property (out_last && ends_short && in_bytes_q < MIN_BYTES);

  // EVENTS
  a_frames_on_last_beat :
  assert property (ev[0] == last_beat_q);

  a_err_counted_as_frame :
  assert property (ev[1] |-> ev[0]);

  a_mismatch_marked :
  assert property (ev[2] |-> ev[1]);

endmodule

bind crs_egress_editor crs_egress_editor_checker #(
    .PORT(PORT)
) u_egress_editor_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_valid         (s_valid),
    .s_ready         (s_ready),
    .s_data          (s_data),
    .m_tdata         (m_tdata),
    .m_tvalid        (m_tvalid),
    .m_tready        (m_tready),
    .m_tlast         (m_tlast),
    .m_tuser         (m_tuser),
    .ev              (ev),
    .first_op        (first_op),
    .buffer_count_reg(buffer_count_reg),
    .buffer_write    (buffer_write),
    .pop             (pop),
    .emit            (emit),
    .emit_last       (emit_last),
    .emit_reset_beat (emit_reset_beat),
    .frame_op        (frame_op),
    .pos_step        (pos_step),
    .tag_index_reg   (tag_index_reg),
    .state_reg       (state_reg),
    .head_cut        (head_cut),
    .words_end       (words_end),
    .emit_user       (emit_user),
    .emit_mismatch   (emit_mismatch)
);
