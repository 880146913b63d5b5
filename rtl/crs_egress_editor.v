// Egress editor that inserts, removes or passes the HSR tag and sends the frame one byte a beat.
`include "crs_defs.vh"

module crs_egress_editor #(
    parameter PORT = 0
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [          2:0] cfg_net_id,
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [`CRS_QW_W-1:0] s_data,
    output wire [          7:0] m_tdata,
    output wire                 m_tvalid,
    input  wire                 m_tready,
    output wire                 m_tlast,
    output wire                 m_tuser,
    output wire [          2:0] ev
);

  // EDIT OPERATIONS
  localparam [1:0] OP_PASS = 2'd0;
  localparam [1:0] OP_INSERT = 2'd1;
  localparam [1:0] OP_REMOVE = 2'd2;

  // ENGINE STATES
  localparam [2:0] ST_RESET_BEAT = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_PAD = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;

  // PORT CONSTANTS
  localparam RING_EGRESS = (PORT == 0) || (PORT == 1);
  localparam [0:0] LAN_ID = (PORT == 1) ? 1'b1 : 1'b0;

  // FRAME CONSTANTS
  localparam [`CRS_LEN_W-1:0] MIN_LEN = `CRS_MIN_FRAME_BYTES;
  localparam [15:0] HSR_ETYPE = `CRS_ETYPE_HSR;
  localparam [`CRS_LEN_W-1:0] TAG_AT_PLAIN = 12'd12;  // byte after SA
  localparam [`CRS_LEN_W-1:0] TAG_AT_VLAN = 12'd16;  // byte after the VLAN tag
  localparam [`CRS_LEN_W-1:0] LSDU_OFFSET = 12'd8;  // header 14 less the 6 tag bytes
  localparam [`CRS_LEN_W-1:0] LSDU_OFFSET_VLAN = 12'd12;
  localparam [2:0] TAG_WORD_PLAIN = 3'd3;
  localparam [2:0] TAG_WORD_VLAN = 3'd4;
  localparam [2:0] TAG_BYTES = 3'd6;
  localparam [2:0] WORD_INDEX_MAX = 3'd7;

  // BUFFER ENTRY
  localparam ENTRY_OP_LO = `CRS_QW_W;
  localparam ENTRY_SKIP = `CRS_QW_W + 2;  // first two bytes are the end of a removed tag
  localparam ENTRY_EMPTY = `CRS_QW_W + 3;  // last word with every byte inside a removed tag
  localparam ENTRY_W = `CRS_QW_W + 4;

  // INPUT WORD
  wire                   in_fire = s_valid & s_ready;
  wire                   in_first = s_data[`CRS_XW_FIRST];
  wire                   in_last = s_data[`CRS_XW_LAST];
  wire [            1:0] in_count = s_data[`CRS_XW_COUNT];
  wire [`CRS_PORT_W-1:0] in_src = s_data[`CRS_XW_SRC];
  wire                   in_src_ring = (in_src == `CRS_PORT_A) || (in_src == `CRS_PORT_B);
  wire                   in_tagged = s_data[`CRS_XW_TAGGED];
  wire [            1:0] first_op;

  // INPUT FRAME STATE
  reg  [            1:0] in_op_reg;
  reg                    in_vlan_reg;
  reg  [            2:0] in_word_reg;
  wire [            1:0] word_op;
  wire                   word_vlan;
  wire [            2:0] word_index;
  wire [            2:0] tag_word;
  wire                   in_tag_word;
  wire                   in_after_tag;
  wire                   in_empty;
  wire                   in_drop;

  // WORD BUFFER
  reg  [    ENTRY_W-1:0] buffer_reg                                                       [0:1];
  reg                    write_ptr_reg;
  reg                    read_ptr_reg;
  reg  [            1:0] buffer_count_reg;
  reg  [            1:0] buffer_count_next;
  wire                   buffer_write;
  reg                    pop;
  reg                    tail_hold_reg;  // last word taken, last beat not yet accepted
  wire                   frame_out;

  // BUFFER HEAD
  wire [    ENTRY_W-1:0] head = buffer_reg[read_ptr_reg];
  wire                   head_valid = buffer_count_reg != 2'd0;
  wire [           31:0] head_data = head[`CRS_XW_DATA];
  wire                   head_first = head[`CRS_XW_FIRST];
  wire                   head_last = head[`CRS_XW_LAST];
  wire [            1:0] head_count = head[`CRS_XW_COUNT];
  wire                   head_err = head[`CRS_XW_ERR];
  wire                   head_vlan = head[`CRS_XW_VLAN];
  wire [           15:0] head_seq = head[`CRS_XW_SEQ];
  wire [ `CRS_LEN_W-1:0] head_plen = head[`CRS_XW_PLEN];
  wire                   head_resend = head[`CRS_QW_RESEND];
  wire                   head_cut = head[`CRS_QW_CUT];
  wire [            1:0] head_op = head[ENTRY_OP_LO+1:ENTRY_OP_LO];
  wire                   head_skip = head[ENTRY_SKIP];
  wire                   head_empty = head[ENTRY_EMPTY];

  // FRAME STATE
  reg  [            2:0] state_reg;
  reg  [            2:0] state_next;
  reg  [            1:0] op_reg;
  reg                    vlan_reg;
  reg                    check_reg;  // cut at the predicted length
  reg  [           15:0] seq_reg;
  reg  [ `CRS_LEN_W-1:0] body_len_reg;
  reg                    pad_reg;  // padded to the minimum
  reg  [ `CRS_LEN_W-1:0] pos_reg;  // frame bytes sent, inserted tag excluded
  reg  [ `CRS_LEN_W-1:0] pos_next;
  reg  [            1:0] byte_index_reg;
  reg  [            1:0] byte_index_next;
  reg  [            2:0] tag_index_reg;
  reg  [            2:0] tag_index_next;
  reg                    err_reg;
  reg                    err_next;
  reg                    mismatch_reg;
  reg                    mismatch_next;

  // FRAME CONTEXT
  wire                   start;
  wire [ `CRS_LEN_W-1:0] start_body_len;
  wire                   start_check;
  wire                   start_pad;
  wire [            1:0] frame_op;
  wire                   frame_check;
  wire [ `CRS_LEN_W-1:0] frame_body_len;
  wire                   frame_pad;
  wire [ `CRS_LEN_W-1:0] tag_at;
  wire                   tag_due;
  wire [ `CRS_LEN_W-1:0] lsdu_size;
  reg  [            7:0] tag_byte;

  // BYTE SELECTION
  wire [            1:0] byte_index;
  reg  [            7:0] data_byte;
  wire                   words_end;
  wire                   word_end;
  wire [ `CRS_LEN_W-1:0] pos_step;
  wire                   cut;
  wire                   short;
  wire                   ends_early;

  // OUTPUT REGISTER
  reg  [            7:0] m_tdata_reg;
  reg                    m_tvalid_reg;
  reg                    m_tlast_reg;
  reg                    m_tuser_reg;
  reg                    out_reset_beat_reg;
  reg                    out_mismatch_reg;
  wire                   out_free;
  reg                    emit;
  reg  [            7:0] emit_data;
  reg                    emit_last;
  reg                    emit_user;
  reg                    emit_mismatch;
  reg                    emit_reset_beat;

  // EVENTS
  reg  [            2:0] ev_reg;
  wire                   frame_sent;

  // EDIT OPERATION
  assign first_op = RING_EGRESS ? (in_src_ring ? OP_PASS : OP_INSERT) :
      ((in_src_ring && in_tagged) ? OP_REMOVE : OP_PASS);

  // TAG REMOVAL ON INPUT
  // The removed tag starts on a word boundary, so its first word is dropped here and the
  // next word is marked to skip its first two bytes. This keeps removal free of bubbles.
  assign word_op = in_first ? first_op : in_op_reg;
  assign word_vlan = in_first ? s_data[`CRS_XW_VLAN] : in_vlan_reg;
  assign word_index = in_first ? 3'd0 : in_word_reg;
  assign tag_word = word_vlan ? TAG_WORD_VLAN : TAG_WORD_PLAIN;
  assign in_tag_word = (word_op == OP_REMOVE) && (word_index == tag_word);
  assign in_after_tag = (word_op == OP_REMOVE) && (word_index == tag_word + 3'd1);
  assign in_empty = in_last && (in_tag_word || (in_after_tag && (in_count < 2'd2)));
  assign in_drop = in_tag_word && !in_last;
  assign buffer_write = in_fire && !in_drop;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_op_reg   <= OP_PASS;
      in_vlan_reg <= 1'b0;
      in_word_reg <= 3'd0;
    end else if (in_fire) begin
      in_op_reg   <= word_op;
      in_vlan_reg <= word_vlan;
      in_word_reg <= (word_index == WORD_INDEX_MAX) ? WORD_INDEX_MAX : word_index + 3'd1;
    end
  end

  // WORD BUFFER
  always @(posedge clk) begin
    if (buffer_write) begin
      buffer_reg[write_ptr_reg] <= {in_empty, in_after_tag, word_op, s_data};
    end
  end

  always @* begin
    buffer_count_next = buffer_count_reg;
    if (buffer_write && !pop) begin
      buffer_count_next = buffer_count_reg + 2'd1;
    end else if (!buffer_write && pop) begin
      buffer_count_next = buffer_count_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg    <= 1'b0;
      read_ptr_reg     <= 1'b0;
      buffer_count_reg <= 2'd0;
    end else begin
      if (buffer_write) begin
        write_ptr_reg <= ~write_ptr_reg;
      end
      if (pop) begin
        read_ptr_reg <= ~read_ptr_reg;
      end
      buffer_count_reg <= buffer_count_next;
    end
  end

  // FRAME HAND-OFF
  // No word is taken from the last word of a frame until its last beat is accepted, because the
  // queue chooses its next frame only when it sees s_ready again. The reset beat counts as a
  // frame.
  assign frame_out = (state_reg == ST_IDLE) && (buffer_count_reg == 2'd0) && out_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_hold_reg <= 1'b1;
    end else if (in_fire && in_last) begin
      tail_hold_reg <= 1'b1;
    end else if (frame_out) begin
      tail_hold_reg <= 1'b0;
    end
  end

  // Both handshakes are gated by rst_n so that nothing is taken or offered in the first cycle of a
  // reset, before the registers have cleared.
  assign s_ready = rst_n && (buffer_count_reg != 2'd2) && !tail_hold_reg;

  // FRAME CONTEXT
  // The first byte leaves in the cycle the first word reaches the head, so the descriptor
  // is taken straight from the head in that cycle and from the frame registers after it.
  assign start = (state_reg == ST_IDLE) && head_valid && head_first;
  assign start_body_len = (head_plen < MIN_LEN) ? MIN_LEN : head_plen;
  assign start_check = (head_op == OP_INSERT) && !head_resend;
  // A frame passed from ring to ring keeps its length, because its LSDU size is fixed.
  assign start_pad = !((head_op == OP_PASS) && RING_EGRESS);

  assign frame_op = start ? head_op : op_reg;
  assign frame_check = start ? start_check : check_reg;
  assign frame_body_len = start ? start_body_len : body_len_reg;
  assign frame_pad = start ? start_pad : pad_reg;

  // TAG BYTES
  assign tag_at = vlan_reg ? TAG_AT_VLAN : TAG_AT_PLAIN;
  assign tag_due = (state_reg != ST_IDLE) && (op_reg == OP_INSERT) &&
      (tag_index_reg != TAG_BYTES) && (pos_reg == tag_at);
  assign lsdu_size = body_len_reg - (vlan_reg ? LSDU_OFFSET_VLAN : LSDU_OFFSET);

  always @* begin
    case (tag_index_reg)
      3'd0: tag_byte = HSR_ETYPE[15:8];
      3'd1: tag_byte = HSR_ETYPE[7:0];
      3'd2: tag_byte = {cfg_net_id, LAN_ID, lsdu_size[11:8]};
      3'd3: tag_byte = lsdu_size[7:0];
      3'd4: tag_byte = seq_reg[15:8];
      default: tag_byte = seq_reg[7:0];
    endcase
  end

  // BYTE SELECTION
  assign byte_index = byte_index_reg | {head_skip, 1'b0};

  always @* begin
    case (byte_index)
      2'd0: data_byte = head_data[31:24];
      2'd1: data_byte = head_data[23:16];
      2'd2: data_byte = head_data[15:8];
      default: data_byte = head_data[7:0];
    endcase
  end

  assign words_end = head_last && (byte_index == head_count);
  assign word_end = (byte_index == 2'd3) || words_end;
  assign pos_step = pos_reg + 12'd1;
  assign cut = frame_check && (pos_step == frame_body_len) && !words_end;
  // A frame shorter than its prediction is padded to 60 bytes at most, never toward the
  // prediction, so that it takes the output for no longer than its own bytes and the tag.
  assign short = words_end && frame_pad && (pos_step < MIN_LEN);
  // A checked frame that the queue ended at its reserved pages keeps at least one page of 60
  // bytes and is no mismatch.
  assign ends_early = frame_check && !head_cut && !(pos_step == frame_body_len);

  // ENGINE
  assign out_free = !m_tvalid_reg || m_tready;

  always @* begin
    state_next      = state_reg;
    pos_next        = pos_reg;
    byte_index_next = byte_index_reg;
    tag_index_next  = tag_index_reg;
    err_next        = err_reg;
    mismatch_next   = mismatch_reg;
    pop             = 1'b0;
    emit            = 1'b0;
    emit_data       = 8'd0;
    emit_last       = 1'b0;
    emit_user       = 1'b0;
    emit_mismatch   = 1'b0;
    emit_reset_beat = 1'b0;

    case (state_reg)
      ST_RESET_BEAT: begin
        if (out_free) begin
          emit            = 1'b1;
          emit_last       = 1'b1;
          emit_user       = 1'b1;
          emit_reset_beat = 1'b1;
          state_next      = ST_IDLE;
        end
      end

      ST_IDLE, ST_DATA: begin
        // stray word outside a frame
        if (state_reg == ST_IDLE && head_valid && !head_first) begin
          pop = 1'b1;
        end else if (out_free && tag_due) begin
          emit           = 1'b1;
          emit_data      = tag_byte;
          tag_index_next = tag_index_reg + 3'd1;
        end else if (head_valid && head_empty) begin
          pop        = 1'b1;
          err_next   = head_err;
          state_next = ST_PAD;
        end else if (out_free && head_valid) begin
          emit      = 1'b1;
          emit_data = data_byte;
          pos_next  = pos_step;
          if (cut) begin
            pop           = 1'b1;
            emit_last     = 1'b1;
            emit_user     = 1'b1;
            emit_mismatch = 1'b1;
            state_next    = head_last ? ST_IDLE : ST_DRAIN;
          end else if (short) begin
            pop           = 1'b1;
            err_next      = head_err;
            // A prediction of 60 bytes is met by any shorter frame once it is padded, so only a
            // longer prediction makes a short frame a mismatch.
            mismatch_next = frame_check && (frame_body_len != MIN_LEN);
            state_next    = ST_PAD;
          end else if (words_end) begin
            pop           = 1'b1;
            emit_last     = 1'b1;
            emit_user     = head_err || ends_early;
            emit_mismatch = ends_early;
            state_next    = ST_IDLE;
          end else begin
            pop             = word_end;
            byte_index_next = word_end ? 2'd0 : byte_index + 2'd1;
            state_next      = ST_DATA;
          end
        end
      end

      ST_PAD: begin
        if (out_free && tag_due) begin
          emit           = 1'b1;
          emit_data      = tag_byte;
          tag_index_next = tag_index_reg + 3'd1;
        end else if (out_free) begin
          emit     = 1'b1;
          pos_next = pos_step;
          if (pos_step >= MIN_LEN) begin
            emit_last     = 1'b1;
            emit_user     = err_reg || mismatch_reg;
            emit_mismatch = mismatch_reg;
            state_next    = ST_IDLE;
          end
        end
      end

      ST_DRAIN: begin
        if (head_valid) begin
          pop = 1'b1;
          if (head_last) begin
            state_next = ST_IDLE;
          end
        end
      end

      default: state_next = ST_IDLE;
    endcase

    if (emit_last) begin
      pos_next        = {`CRS_LEN_W{1'b0}};
      byte_index_next = 2'd0;
      tag_index_next  = 3'd0;
      err_next        = 1'b0;
      mismatch_next   = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_RESET_BEAT;
      op_reg         <= OP_PASS;
      vlan_reg       <= 1'b0;
      check_reg      <= 1'b0;
      pad_reg        <= 1'b0;
      pos_reg        <= {`CRS_LEN_W{1'b0}};
      byte_index_reg <= 2'd0;
      tag_index_reg  <= 3'd0;
      err_reg        <= 1'b0;
      mismatch_reg   <= 1'b0;
    end else begin
      state_reg      <= state_next;
      pos_reg        <= pos_next;
      byte_index_reg <= byte_index_next;
      tag_index_reg  <= tag_index_next;
      err_reg        <= err_next;
      mismatch_reg   <= mismatch_next;
      if (start && out_free) begin
        op_reg    <= frame_op;
        vlan_reg  <= head_vlan;
        check_reg <= frame_check;
        pad_reg   <= frame_pad;
      end
    end
  end

  always @(posedge clk) begin
    if (start && out_free) begin
      seq_reg      <= head_seq;
      body_len_reg <= frame_body_len;
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      m_tdata_reg        <= 8'd0;
      m_tvalid_reg       <= 1'b0;
      m_tlast_reg        <= 1'b0;
      m_tuser_reg        <= 1'b0;
      out_reset_beat_reg <= 1'b0;
      out_mismatch_reg   <= 1'b0;
    end else if (emit) begin
      m_tdata_reg        <= emit_data;
      m_tvalid_reg       <= 1'b1;
      m_tlast_reg        <= emit_last;
      m_tuser_reg        <= emit_user;
      out_reset_beat_reg <= emit_reset_beat;
      out_mismatch_reg   <= emit_mismatch;
    end else if (m_tready) begin
      m_tvalid_reg <= 1'b0;
    end
  end

  assign m_tdata = m_tdata_reg;
  assign m_tvalid = rst_n && m_tvalid_reg;
  assign m_tlast = m_tlast_reg;
  assign m_tuser = m_tuser_reg;

  // EVENTS
  assign frame_sent = m_tvalid_reg && m_tready && m_tlast_reg && !out_reset_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_reg <= 3'd0;
    end else begin
      ev_reg <= {frame_sent && out_mismatch_reg, frame_sent && m_tuser_reg, frame_sent};
    end
  end

  assign ev = ev_reg;

endmodule
