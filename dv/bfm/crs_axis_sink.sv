// AXI4-Stream byte sink that collects frames from one output port.
module crs_axis_sink
  import crs_rng_pkg::*;
#(
    parameter int STREAM = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    input  logic   [7:0] s_tdata,
    input  logic         s_tvalid,
    output logic         s_tready,
    input  logic         s_tlast,
    input  logic         s_tuser
);

  localparam int READY_LINE = 0;  // three in eight, a waiting MAC may take its first byte at once
  localparam int READY_ALWAYS = 1;
  localparam int READY_RANDOM = 2;
  localparam int READY_NEVER = 3;
  localparam int READY_WIRE = 4;  // three in eight, and 24 byte times after every frame

  localparam int CREDIT_BYTE = 8;
  localparam int CREDIT_STEP = 3;
  localparam int CREDIT_LIMIT = CREDIT_BYTE + CREDIT_STEP - 1;  // keeps the fraction, allows no burst
  localparam int GAP_BYTES = 24;

  // COLLECTED FRAMES
  byte unsigned frame_bytes[$];
  int frame_length[$];
  bit frame_error[$];
  longint frame_first_cycle[$];
  longint frame_last_cycle[$];
  int frame_epoch[$];  // resets seen before the frame
  int frames_seen;
  int resets_seen;

  // RESET MARKER
  bit want_marker;
  int beats_before_marker;
  int markers_seen;

  // PROTOCOL CHECK
  int protocol_errors;
  string first_protocol_error;

  int mode;
  int random_percent;
  crs_rng ready_rng;  // random tready draws every cycle, so it keeps apart from $urandom
  int credit;
  bit in_frame;
  bit presented;
  bit last_rst_n;
  int reset_cycles;
  longint current_first;
  byte unsigned current_bytes[$];
  bit hold_valid;
  logic [9:0] hold_beat;

  initial begin : g_setup
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ready_rng = new(32'(seed) * 32'hC2B2_AE35 + 32'(STREAM) * 32'h27D4_EB2F + 32'h1656_67B1);
    mode = READY_LINE;
    random_percent = 50;
    credit = CREDIT_BYTE;
    in_frame = 0;
    presented = 0;
    last_rst_n = 1;
    reset_cycles = 0;
    resets_seen = 0;
    frames_seen = 0;
    want_marker = 1;
    beats_before_marker = 0;
    markers_seen = 0;
    protocol_errors = 0;
    hold_valid = 0;
    s_tready = 1'b0;
  end

  function automatic void set_mode(int value, int percent = 50);
    mode = value;
    random_percent = percent;
  endfunction

  function automatic void note_error(string text);
    if (protocol_errors == 0) first_protocol_error = text;
    protocol_errors = protocol_errors + 1;
  endfunction

  function automatic void clear_frames();
    frame_bytes.delete();
    frame_length.delete();
    frame_error.delete();
    frame_first_cycle.delete();
    frame_last_cycle.delete();
    frame_epoch.delete();
  endfunction

  always @(posedge clk) begin
    bit accepted;

    accepted = s_tvalid && s_tready && rst_n;

    if (!rst_n) begin
      // A new reset starts a new marker hunt and drops any partial frame
      if (last_rst_n) resets_seen = resets_seen + 1;
      reset_cycles = reset_cycles + 1;
      if (reset_cycles > 1 && s_tvalid === 1'b1)
        note_error($sformatf("tvalid high in reset at cycle %0d", cycle));
      want_marker = 1;
      in_frame = 0;
      presented = 0;
      current_bytes.delete();
      hold_valid = 0;
    end else begin
      reset_cycles = 0;
      // tvalid and the beat must hold until taken
      if (hold_valid && !s_tvalid)
        note_error($sformatf("tvalid dropped before tready at cycle %0d", cycle));
      else if (hold_valid && hold_beat != {s_tdata, s_tlast, s_tuser})
        note_error($sformatf("beat changed before tready at cycle %0d", cycle));
      hold_valid = s_tvalid && !s_tready;
      hold_beat  = {s_tdata, s_tlast, s_tuser};
    end

    last_rst_n = rst_n;

    // Latency counts from the first cycle a frame's byte 0 is offered
    if (rst_n && s_tvalid && !want_marker && !in_frame && !presented) begin
      presented = 1;
      current_first = cycle;
    end

    if (accepted) begin
      if (want_marker) begin
        if (s_tdata != 8'h00) note_error($sformatf("reset marker carries 0x%02h", s_tdata));
        if (s_tlast && s_tuser) begin
          want_marker  = 0;
          markers_seen = markers_seen + 1;
        end else begin
          beats_before_marker = beats_before_marker + 1;
        end
      end else begin
        in_frame = 1;
        current_bytes.push_back(s_tdata);
        if (mode == READY_LINE || mode == READY_WIRE) credit = credit - CREDIT_BYTE;
        if (s_tlast && mode == READY_WIRE) credit = credit - GAP_BYTES * CREDIT_BYTE;
        if (s_tlast) begin
          foreach (current_bytes[i]) frame_bytes.push_back(current_bytes[i]);
          frame_length.push_back(current_bytes.size());
          frame_error.push_back(s_tuser);
          frame_first_cycle.push_back(current_first);
          frame_last_cycle.push_back(cycle);
          frame_epoch.push_back(resets_seen);
          frames_seen = frames_seen + 1;
          current_bytes.delete();
          in_frame  = 0;
          presented = 0;
        end
      end
    end

    // TREADY PATTERN
    credit = credit + CREDIT_STEP;
    if (credit > CREDIT_LIMIT) credit = CREDIT_LIMIT;
    case (mode)
      READY_LINE, READY_WIRE: s_tready <= credit >= CREDIT_BYTE || want_marker;
      READY_ALWAYS:           s_tready <= 1'b1;
      READY_RANDOM:           s_tready <= ready_rng.next() % 100 < random_percent || want_marker;
      default:                s_tready <= want_marker;
    endcase
  end

endmodule
