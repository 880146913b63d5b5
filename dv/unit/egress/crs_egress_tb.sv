// Unit testbench of the egress queue and editor at the host output and at ring output A.
`include "crs_defs.vh"

module crs_egress_tb;

  import crs_rng_pkg::*;

  // The driver updates its own state with blocking assignments on purpose.
  /* verilator lint_off BLKSEQ */

  localparam int HOST_PORT = 3;  // frames from A, B and the interlink pass unedited
  localparam int RING_PORT = 0;  // interlink frames gain a tag, ring frames pass
  localparam int SOURCES = 3;
  localparam int SOURCE_B = 1;
  localparam int SOURCE_INTER = 2;
  localparam int PAGE_BYTES = 64;
  localparam int MAX_FRAME = 1536;
  localparam int WATCHDOG_CYCLES = 4000000;

  // The sources wait on the queue's backlog and the sink draws every cycle, so both keep
  // streams of their own apart from the test's.
  crs_rng source_rng = seeded_stream(0);
  crs_rng sink_rng = seeded_stream(1);
  localparam int BACKLOG_BYTES = 1600;  // keeps every admission within the quotas
  localparam int MAC_GAP_CYCLES = 64;  // preamble, FCS and gap after a frame at line rate

  localparam int READY_ALWAYS = 0;
  localparam int READY_LINE = 1;
  localparam int READY_RANDOM = 2;

  // DUT SIGNALS
  // A test drives one of the two outputs, chosen by out_port, and the other stays idle.
  logic                    clk;
  logic                    rst_n;
  logic [`CRS_PHASE_W-1:0] phase = '0;
  int                      out_port = HOST_PORT;
  logic [  `CRS_LEN_W-1:0] maxf_express = 12'd1536;
  logic [  `CRS_LEN_W-1:0] maxf_normal = 12'd1536;
  logic                    in_valid;
  logic [   `CRS_XW_W-1:0] in_data;
  logic [ `CRS_PORT_W-1:0] in_src;
  wire                     adm_valid;
  wire                     adm_refused;
  wire  [ `CRS_PORT_W-1:0] adm_src;
  wire  [             2:0] queue_ev;
  wire  [             7:0] m_tdata;
  wire                     m_tvalid;
  logic                    m_tready;
  wire                     m_tlast;
  wire                     m_tuser;
  wire  [             2:0] editor_ev;

  // OUTPUTS
  // Output 0 is the host, output 1 ring A. Only the one named by out_port gets words.
  localparam int OUTPUTS = 2;
  localparam int OUTPUT_PORT[OUTPUTS] = '{HOST_PORT, RING_PORT};

  wire                   out_adm_valid  [OUTPUTS];
  wire                   out_adm_refused[OUTPUTS];
  wire [`CRS_PORT_W-1:0] out_adm_src    [OUTPUTS];
  wire [            2:0] out_queue_ev   [OUTPUTS];
  wire [            7:0] out_tdata      [OUTPUTS];
  wire                   out_tvalid     [OUTPUTS];
  wire                   out_tlast      [OUTPUTS];
  wire                   out_tuser      [OUTPUTS];
  wire [            2:0] out_editor_ev  [OUTPUTS];

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
    wire                 q_valid;
    wire                 q_ready;
    wire [`CRS_QW_W-1:0] q_data;

    crs_egress_queue #(
        .PORT(OUTPUT_PORT[o])
    ) u_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_maxf_express (maxf_express),
        .cfg_maxf_normal  (maxf_normal),
        .cfg_quota_express(9'd160),
        .cfg_quota_normal (9'd160),
        .phase            (phase),
        .in_valid         (in_valid && (out_port == OUTPUT_PORT[o])),
        .in_data          (in_data),
        .in_src           (in_src),
        .m_valid          (q_valid),
        .m_ready          (q_ready),
        .m_data           (q_data),
        .adm_valid        (out_adm_valid[o]),
        .adm_refused      (out_adm_refused[o]),
        .adm_src          (out_adm_src[o]),
        .ev               (out_queue_ev[o])
    );

    crs_egress_editor #(
        .PORT(OUTPUT_PORT[o])
    ) u_editor (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg_net_id(3'd0),
        .s_valid   (q_valid),
        .s_ready   (q_ready),
        .s_data    (q_data),
        .m_tdata   (out_tdata[o]),
        .m_tvalid  (out_tvalid[o]),
        .m_tready  (m_tready),
        .m_tlast   (out_tlast[o]),
        .m_tuser   (out_tuser[o]),
        .ev        (out_editor_ev[o])
    );
  end

  // OUTPUT UNDER TEST
  wire selected = (out_port == RING_PORT);

  assign adm_valid   = out_adm_valid[selected];
  assign adm_refused = out_adm_refused[selected];
  assign adm_src     = out_adm_src[selected];
  assign queue_ev    = out_queue_ev[selected];
  assign m_tdata     = out_tdata[selected];
  assign m_tvalid    = out_tvalid[selected];
  assign m_tlast     = out_tlast[selected];
  assign m_tuser     = out_tuser[selected];
  assign editor_ev   = out_editor_ev[selected];

  // FRAMES
  typedef struct {
    int           id;
    int           source;
    bit           express;
    bit           held;
    bit           hold;             // HOLD bit of the first word
    int           plen;             // predicted length, zero when unknown
    bit           tag;              // carries an HSR tag on ingress
    bit           vlan;
    bit           error;
    bit           fast;             // a word in every slot rather than at line rate
    byte unsigned data[$];
    bit           dropped;          // held and not sent
    byte unsigned expected[$];
    bit           expect_user;
    bit           expect_mismatch;
    longint       queued;           // cycle of the word it joins its queue on
    bit           sent;
  } frame_t;

  frame_t frames[$];
  int pending[SOURCES][$];  // frame indices not yet started, per source
  int current[SOURCES];  // frame being sent, or -1
  int word_index[SOURCES];
  int credit[SOURCES];
  longint idle_until[SOURCES];
  int expected_order[SOURCES][2][$];  // frame indices per source and class, in send order

  longint cycle = 0;
  int mode;
  int backlog;  // bytes sent in and not yet out
  int errors;
  int frames_out;
  int express_waits;
  int held_drops;
  int held_drops_seen;
  int refused;
  int mismatches_seen;
  int mismatches_expected;
  int errors_seen;
  int errors_expected;
  int mismatch_index = -1;  // frame whose mismatch event is due in the next cycle
  longint mismatch_cycle;
  bit done_sending;

  function automatic void fail(string text);
    if (errors < 10) $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // CLOCK AND CALENDAR
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= phase + 1'b1;
  end

  // A word from input s reaches the output in the cycle after phase out_port - s.
  function automatic int slot_source(logic [`CRS_PHASE_W-1:0] now);
    int previous;
    previous = (int'(now) + 3) % 4;
    if (previous == 0) return -1;
    return (out_port - previous + 4) % 4;
  endfunction

  // SOURCES
  function automatic logic [`CRS_XW_W-1:0] word_of(int index, int position);
    logic [`CRS_XW_W-1:0] word;
    int length;
    length = frames[index].data.size();
    word   = '0;
    for (int b = 0; b < 4; b++)
    if (position * 4 + b < length)
      word[`CRS_XW_DATA] |= 32'(frames[index].data[position*4+b]) << (24 - 8 * b);
    word[`CRS_XW_FIRST] = position == 0;
    word[`CRS_XW_LAST]  = (position + 1) * 4 >= length;
    word[`CRS_XW_COUNT] = word[`CRS_XW_LAST] ? 2'((length - 1) % 4) : 2'd3;
    word[`CRS_XW_ERR]   = word[`CRS_XW_LAST] && frames[index].error;
    if (position == 0) begin
      word[`CRS_XW_EXPRESS] = frames[index].express;
      word[`CRS_XW_SRC] = `CRS_PORT_W'(frames[index].source);
      word[`CRS_XW_HOLD] = frames[index].hold;
      word[`CRS_XW_SEQ] = 16'(frames[index].id);
      word[`CRS_XW_PLEN] = `CRS_LEN_W'(frames[index].plen);
      word[`CRS_XW_TAGGED] = frames[index].tag;
      word[`CRS_XW_VLAN] = frames[index].vlan;
    end
    return word;
  endfunction

  always @(posedge clk) begin
    int source;
    int index;
    in_valid <= 1'b0;
    in_data  <= '0;
    in_src   <= '0;
    for (int s = 0; s < SOURCES; s++) if (credit[s] < 32) credit[s] += 3;
    source = slot_source(phase + 1'b1);
    if (rst_n && source >= 0 && source < SOURCES) begin
      if (current[source] < 0 && pending[source].size() != 0 && cycle >= idle_until[source] &&
          backlog < BACKLOG_BYTES) begin
        current[source] = pending[source].pop_front();
        word_index[source] = 0;
        backlog += frames[current[source]].data.size();
      end
      index = current[source];
      if (index >= 0 && (frames[index].fast || credit[source] >= 32)) begin
        if (!frames[index].fast) credit[source] -= 32;
        in_valid <= 1'b1;
        in_src   <= `CRS_PORT_W'(source);
        in_data  <= word_of(index, word_index[source]);
        if (word_index[source] == 0 && !frames[index].held) frames[index].queued = cycle + 1;
        word_index[source]++;
        if (word_index[source] * 4 >= frames[index].data.size()) begin
          if (frames[index].held) frames[index].queued = cycle + 1;
          if (frames[index].dropped) begin
            held_drops++;
            backlog -= frames[index].data.size();
          end
          current[source] = -1;
          idle_until[source] = cycle + longint'(source_rng.range(0, frames[index].fast ? 8 : 80));
        end
      end
    end
  end

  // ADMISSION
  always @(posedge clk) begin
    if (rst_n && adm_valid && adm_refused) begin
      refused++;
      fail($sformatf("input %0d refused at admission", adm_src));
    end
    if (rst_n && queue_ev[2]) begin
      held_drops_seen++;
      drops_in_gap++;
    end
    if (rst_n && editor_ev[1]) errors_seen++;
    if (rst_n && editor_ev[2]) mismatches_seen++;
    if (rst_n && mismatch_index >= 0 && cycle == mismatch_cycle + 1) begin
      if (editor_ev[2] != frames[mismatch_index].expect_mismatch)
        fail($sformatf("frame %0d mismatch event %0d", mismatch_index, editor_ev[2]));
      mismatch_index = -1;
    end
  end

  // SINK
  byte unsigned out_bytes[$];
  longint out_first;
  longint last_end;  // cycle the last beat of the previous frame, or the reset beat, was taken
  bit marker_seen;
  bit in_frame;
  bit offered;
  int gap_min;  // idle cycles from a last beat to the next first beat, with a frame waiting
  int gap_max;
  int drops_in_gap;  // held frames dropped since the last beat
  int gaps_after_drops;  // measured gaps in which a dropped frame went first

  function automatic bit frame_waiting(longint by);
    foreach (frames[f])
      if (!frames[f].sent && !frames[f].dropped && frames[f].queued != 0 && frames[f].queued <= by)
        return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tready <= 1'b0;
    end else begin
      case (mode)
        READY_ALWAYS: m_tready <= 1'b1;
        READY_LINE:   m_tready <= (sink_rng.range(0, 7) < 3);
        default:      m_tready <= (sink_rng.range(0, 1) == 0);
      endcase
    end
  end

  always @(posedge clk) begin
    int gap;
    if (rst_n && m_tvalid && marker_seen && !in_frame && !offered) begin
      offered = 1;
      if (frame_waiting(last_end)) begin
        gap = int'(cycle - last_end);
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
        if (drops_in_gap != 0) gaps_after_drops++;
      end
    end
    if (rst_n && m_tvalid && m_tready) begin
      if (!marker_seen) begin
        if (!(m_tlast && m_tuser && m_tdata == 8'd0)) fail("first beat is not the reset beat");
        marker_seen = 1;
        last_end = cycle;
      end else begin
        if (!in_frame) out_first = cycle;
        in_frame = 1;
        out_bytes.push_back(m_tdata);
        if (m_tlast) begin
          frame_done(m_tuser);
          out_bytes.delete();
          in_frame = 0;
          offered = 0;
          last_end = cycle;
          drops_in_gap = 0;
        end
      end
    end
  end

  // CHECKS
  // A normal frame must not start while an express frame that was queued by the end of the
  // frame before it is still waiting.
  function automatic void frame_done(bit tuser);
    int id;
    int index;
    int expected;
    if (out_bytes.size() < 4) begin
      fail("frame shorter than its id");
      return;
    end
    id = {out_bytes[0], out_bytes[1], out_bytes[2], out_bytes[3]};
    if (id < 0 || id >= frames.size()) begin
      fail($sformatf("unknown frame id %0d", id));
      return;
    end
    index = id;
    if (frames[index].sent) fail($sformatf("frame %0d sent twice", id));
    frames[index].sent = 1;
    frames_out++;
    backlog -= frames[index].data.size();

    if (expected_order[frames[index].source][frames[index].express].size() == 0) begin
      fail($sformatf("frame %0d not expected", id));
      return;
    end
    expected = expected_order[frames[index].source][frames[index].express].pop_front();
    if (expected != index)
      fail($sformatf("frame %0d left before frame %0d of its input and class", id, expected));
    if (frames[index].dropped) fail($sformatf("held frame %0d sent", id));
    if (out_bytes.size() != frames[index].expected.size())
      fail($sformatf(
           "frame %0d has %0d bytes out, %0d expected",
           id,
           out_bytes.size(),
           frames[index].expected.size()
           ));
    else if (out_bytes != frames[index].expected) fail($sformatf("frame %0d data differs", id));
    if (tuser != frames[index].expect_user) fail($sformatf("frame %0d tuser %0d", id, tuser));
    mismatch_index = index;
    mismatch_cycle = cycle;
    if (frames[index].expect_mismatch) mismatches_expected++;
    if (frames[index].expect_user) errors_expected++;

    if (!frames[index].express) begin
      foreach (frames[e]) begin
        if (frames[e].express && !frames[e].sent && !frames[e].dropped && frames[e].queued != 0 &&
            frames[e].queued <= last_end) begin
          express_waits++;
          fail($sformatf(
               "normal frame %0d (first beat %0d) went before express frame %0d queued at %0d, previous frame ended at %0d",
               id,
               out_first,
               e,
               frames[e].queued,
               last_end
               ));
        end
      end
    end
  endfunction

  // STIMULUS
  function automatic frame_t new_frame(int source, bit express, bit held, bit error, bit fast,
                                       int length);
    frame_t frame;
    frame.id = frames.size();
    frame.source = source;
    frame.express = express;
    frame.held = held;
    frame.hold = held;
    frame.plen = 0;
    frame.tag = 0;
    frame.vlan = 0;
    frame.error = error;
    frame.fast = fast;
    frame.queued = 0;
    frame.sent = 0;
    for (int b = 0; b < length; b++)
      frame.data.push_back(b < 4 ? 8'(frame.id >> (24 - 8 * b)) : 8'($urandom));
    frame.dropped = held && error;
    frame.expected = frame.data;
    frame.expect_user = error;
    frame.expect_mismatch = 0;
    return frame;
  endfunction

  task automatic push_frame(frame_t frame);
    frames.push_back(frame);
    pending[frame.source].push_back(frame.id);
    if (!frame.dropped) expected_order[frame.source][frame.express].push_back(frame.id);
  endtask

  task automatic add_frame(int source, bit express, bit held, bit error, bit fast, int length);
    push_frame(new_frame(source, express, held, error, fast, length));
  endtask

  // RING OUTPUT EXPECTATIONS
  // A class keeps the pages of one descriptor word and its maximum frame in words, so a longer
  // frame is ended after that many bytes.
  function automatic int kept_bytes(bit express);
    int maximum;
    int pages;
    maximum = express ? int'(maxf_express) : int'(maxf_normal);
    pages   = (4 + (maximum + 3) / 4 * 4 + PAGE_BYTES - 1) / PAGE_BYTES;
    return pages * PAGE_BYTES - 4;
  endfunction

  // The tag goes after SA, or after a VLAN tag, and carries the LSDU size of a frame of size
  // bytes, which counts from the path word to the end of the tagged frame.
  function automatic void insert_tag(ref byte unsigned result[$], input byte unsigned data[$],
                                     input int count, input int size, input int id,
                                     input bit vlan = 0);
    bit [11:0] lsdu;
    int at;
    at   = vlan ? 16 : 12;
    lsdu = 12'(size + 6 - (vlan ? 18 : 14));
    result.delete();
    for (int b = 0; b < at; b++) result.push_back(data[b]);
    result.push_back(8'h89);
    result.push_back(8'h2F);
    result.push_back({4'd0, lsdu[11:8]});
    result.push_back(lsdu[7:0]);
    result.push_back(8'(id >> 8));
    result.push_back(8'(id));
    for (int b = at; b < count; b++) result.push_back(data[b]);
  endfunction

  // A ring frame passes as kept. An interlink frame gains a tag whose LSDU size comes from its
  // prediction when it cuts through and from its length when it is held, and a held frame that
  // does not fit its pages is dropped. A cut-through frame ends at its prediction when that falls
  // inside what was kept. When it fits its pages and is shorter than a longer prediction, it ends
  // with its own last byte, or with padding to 60 bytes, as a mismatch. Otherwise it ends where
  // the queue ended it, without a mismatch.
  task automatic add_ring_frame(int source, bit express, bit error, bit fast, int length, int plen,
                                input bit vlan = 0);
    frame_t frame;
    byte unsigned body[$];
    int kept;
    int predicted;
    bit over;
    frame = new_frame(source, express, source == SOURCE_INTER && plen == 0, error, fast, length);
    frame.hold = 0;
    frame.plen = plen;
    frame.vlan = vlan;
    if (vlan) begin
      frame.data[12] = 8'h81;
      frame.data[13] = 8'h00;
    end
    predicted = (plen != 0 && plen < 60) ? 60 : plen;
    kept = kept_bytes(express);
    over = length > kept;
    body = frame.data[0:(over?kept : length)-1];
    frame.expect_user = error || over;

    if (source != SOURCE_INTER) begin
      frame.expected = body;
    end else if (plen == 0) begin
      frame.dropped = error || over;
      insert_tag(frame.expected, body, length, length, frame.id, vlan);
    end else if (predicted < body.size()) begin
      // A good frame that fits its pages and outruns its prediction is sent again, which
      // these tests leave out.
      if (!over) $fatal(1, "frame %0d fits its pages and is longer than its prediction", frame.id);
      insert_tag(frame.expected, body, predicted, predicted, frame.id, vlan);
      frame.expect_user = 1;
      frame.expect_mismatch = 1;
    end else if (over) begin
      insert_tag(frame.expected, body, kept, predicted, frame.id, vlan);
    end else begin
      while (body.size() < 60) body.push_back(8'h00);
      insert_tag(frame.expected, body, body.size(), predicted, frame.id, vlan);
      if (predicted > body.size()) begin
        frame.expect_user = 1;
        frame.expect_mismatch = 1;
      end
    end
    push_frame(frame);
  endtask

  function automatic int random_length(int longest);
    case ($urandom_range(
        3
    ))
      0: return 60;
      1: return 60 + $urandom_range(60);
      2: return 60 + $urandom_range(longest - 60);
      default: return longest - $urandom_range(3);
    endcase
  endfunction

  // Mixed classes, held and cut-through frames, errors, both paces.
  task automatic load_random(int count);
    int source;
    bit held;
    for (int k = 0; k < count; k++) begin
      source = $urandom_range(SOURCES - 1);
      held   = $urandom_range(2) == 0;
      add_frame(source, $urandom_range(3) == 0, held, $urandom_range(7) == 0,
                held || $urandom_range(1) == 0, random_length(MAX_FRAME));
    end
  endtask

  // Long normal frames keep the output busy, short express frames arrive in between, and long
  // held frames with an error give the page walker work beside the reads.
  task automatic load_priority(int count);
    for (int k = 0; k < count; k++) begin
      add_frame(0, 0, 0, 0, 1, 400 + $urandom_range(MAX_FRAME - 400));
      add_frame(1, $urandom_range(1) == 0, 0, 0, 0, 60 + $urandom_range(140));
      add_frame(2, 0, 1, $urandom_range(1) == 0, 1, 600 + $urandom_range(MAX_FRAME - 600));
      if ($urandom_range(2) == 0) add_frame(2, 1, 1, 0, 1, 60 + $urandom_range(200));
    end
  endtask

  // Minimum frames keep the output busy while held frames with an error, one byte a cycle as a
  // host may send them, queue between them. Every one of these frames is dropped, so the
  // output must still offer each good frame within the 64 cycles a MAC spends after a frame.
  task automatic load_drop_stream(int count);
    for (int k = 0; k < count; k++) begin
      add_frame(0, 0, 0, 0, 1, 60);
      for (int d = 0; d < 4; d++) add_frame(2, 0, 1, 1, 1, 60);
    end
  endtask

  // A tagged ring frame loses its tag at the host output, and every frame there is padded to
  // 60 bytes.
  task automatic add_host_frame(int source, bit express, bit error, bit fast, int length);
    frame_t frame;
    byte unsigned body[$];
    int kept;
    bit over;
    frame = new_frame(source, express, 0, error, fast, length);
    frame.tag = source != SOURCE_INTER;
    kept = kept_bytes(express);
    over = length > kept;
    body = frame.data[0:(over?kept : length)-1];
    frame.expected.delete();
    foreach (body[b]) if (!frame.tag || b < 12 || b >= 18) frame.expected.push_back(body[b]);
    while (frame.expected.size() < 60) frame.expected.push_back(8'h00);
    frame.expect_user = error || over;
    push_frame(frame);
  endtask

  // Frames at ring output A on both sides of their class's reserved pages. Interlink frames cut
  // through with a correct prediction, a longer one, or one below what the pages keep, or are
  // held with an unknown length, and ring B frames pass.
  task automatic load_cut_pages(int count);
    bit express;
    bit inter;
    int kept;
    int length;
    int plen;
    int pick;
    for (int k = 0; k < count; k++) begin
      express = $urandom_range(2) == 0;
      inter = $urandom_range(3) != 0;
      kept = kept_bytes(express);
      pick = $urandom_range(2);
      case (pick)
        0: length = kept - 3 + $urandom_range(7);
        1: length = 60 + $urandom_range(kept - 60);
        default: length = 60 + $urandom_range(MAX_FRAME - 60);
      endcase
      if (length < 60) length = 60;
      plen = length;
      if (inter) begin
        pick = $urandom_range(3);
        case (pick)
          0: plen = 0;
          1: plen = length;
          2:
          if (length > kept) plen = kept + $urandom_range(MAX_FRAME - kept);
          else plen = length + $urandom_range(MAX_FRAME - length < 40 ? MAX_FRAME - length : 40);
          default: if (length > kept && kept > 60) plen = 60 + $urandom_range(kept - 61);
        endcase
      end
      add_ring_frame(inter ? SOURCE_INTER : SOURCE_B, express, $urandom_range(7) == 0,
                     $urandom_range(1) == 0, length, inter ? plen : 0);
    end
  endtask

  // Interlink frames shorter than their prediction at ring output A in both classes, plain and
  // with a VLAN tag, among frames that meet their prediction and ring B frames. One express page
  // keeps 60 bytes, so every express interlink frame fits its pages.
  task automatic load_short_pred(int count);
    bit express;
    bit vlan;
    int length;
    int own;
    int plen;
    int pick;
    add_ring_frame(SOURCE_INTER, 1, 0, 0, 60, 1500);
    add_ring_frame(SOURCE_INTER, 1, 0, 0, 40, 100, 1);
    add_ring_frame(SOURCE_INTER, 0, 0, 0, 59, 61);
    add_ring_frame(SOURCE_INTER, 0, 0, 0, 300, 1500, 1);
    add_ring_frame(SOURCE_INTER, 1, 0, 0, 30, 60);
    add_ring_frame(SOURCE_INTER, 0, 1, 0, 80, 200);
    for (int k = 0; k < count; k++) begin
      express = $urandom_range(1) == 0;
      vlan = $urandom_range(1) == 0;
      if ($urandom_range(4) == 0) begin
        add_ring_frame(SOURCE_B, express, $urandom_range(7) == 0, $urandom_range(1) == 0,
                       60 + $urandom_range(express ? 0 : 400), 0, vlan);
        continue;
      end
      length = express ? 24 + $urandom_range(36) : 24 + $urandom_range(1400);
      own = length < 60 ? 60 : length;
      pick = $urandom_range(3);
      case (pick)
        0: plen = own;
        1: plen = 1500;
        default: plen = own + 1 + $urandom_range(MAX_FRAME - own - 1);
      endcase
      add_ring_frame(SOURCE_INTER, express, $urandom_range(7) == 0, $urandom_range(3) == 0, length,
                     plen, vlan);
    end
  endtask

  // Tagged ring frames and interlink frames at the host output on both sides of their class's
  // reserved pages.
  task automatic load_cut_pages_host(int count);
    bit express;
    int kept;
    int length;
    int pick;
    for (int k = 0; k < count; k++) begin
      express = $urandom_range(2) == 0;
      kept = kept_bytes(express);
      pick = $urandom_range(2);
      case (pick)
        0: length = kept - 3 + $urandom_range(7);
        1: length = 60 + $urandom_range(kept - 60);
        default: length = 60 + $urandom_range(MAX_FRAME - 60);
      endcase
      if (length < 60) length = 60;
      add_host_frame($urandom_range(SOURCES - 1), express, $urandom_range(7) == 0,
                     $urandom_range(1) == 0, length);
    end
  endtask

  // RUN
  string test;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    frames_out = 0;
    express_waits = 0;
    held_drops = 0;
    held_drops_seen = 0;
    refused = 0;
    mismatches_seen = 0;
    mismatches_expected = 0;
    errors_seen = 0;
    errors_expected = 0;
    backlog = 0;
    marker_seen = 0;
    in_frame = 0;
    offered = 0;
    gap_min = 1 << 30;
    gap_max = 0;
    drops_in_gap = 0;
    gaps_after_drops = 0;
    last_end = 0;
    for (int s = 0; s < SOURCES; s++) begin
      current[s] = -1;
      credit[s] = 0;
      idle_until[s] = 0;
    end

    case (test)
      "random": begin
        mode = READY_RANDOM;
        load_random(600);
      end
      "random_line": begin
        mode = READY_LINE;
        load_random(400);
      end
      "random_fast": begin
        mode = READY_ALWAYS;
        load_random(600);
      end
      "priority": begin
        mode = READY_LINE;
        load_priority(120);
      end
      "drop_stream": begin
        mode = READY_LINE;
        load_drop_stream(200);
      end
      "cut_pages": begin
        mode = READY_LINE;
        out_port = RING_PORT;
        maxf_normal = 12'd100;
        maxf_express = 12'd60;
        load_cut_pages(300);
      end
      "cut_pages_host": begin
        mode = READY_LINE;
        maxf_normal = 12'd100;
        maxf_express = 12'd60;
        load_cut_pages_host(300);
      end
      "short_pred": begin
        mode = READY_ALWAYS;
        out_port = RING_PORT;
        maxf_express = 12'd60;
        load_short_pred(240);
      end
      "cut_pages_large": begin
        mode = READY_RANDOM;
        out_port = RING_PORT;
        maxf_normal = 12'd1000;
        maxf_express = 12'd200;
        load_cut_pages(200);
      end
      default: begin
        $display("ERROR unknown test %s", test);
        $finish;
      end
    endcase

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        wait (frames_out + held_drops == frames.size());
        repeat (200) @(posedge clk);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail($sformatf("time-out with %0d of %0d frames out", frames_out + held_drops, frames.size()
             ));
      end
    join_any

    if (held_drops_seen != held_drops)
      fail($sformatf("%0d held frames dropped, %0d expected", held_drops_seen, held_drops));
    if (frames_out != frames.size() - held_drops)
      fail($sformatf("%0d frames out, %0d expected", frames_out, frames.size() - held_drops));
    if (errors_seen != errors_expected)
      fail($sformatf("%0d frames counted in error, %0d expected", errors_seen, errors_expected));
    if (mismatches_seen != mismatches_expected)
      fail($sformatf(
           "%0d prediction mismatches counted, %0d expected", mismatches_seen, mismatches_expected
           ));
    $display("%0d frames out, %0d held frames dropped, %0d in error, %0d mismatches, %0d cycles",
             frames_out, held_drops, errors_seen, mismatches_seen, cycle);
    $display("idle cycles between a last beat and the next first beat with a frame waiting: %0d to %0d",
             gap_min, gap_max);
    $display("%0d frames offered after a dropped frame", gaps_after_drops);
    if (test == "drop_stream" && gaps_after_drops < frames_out / 4)
      fail($sformatf("only %0d of %0d frames followed a dropped frame", gaps_after_drops, frames_out));
    if (test == "drop_stream" && gap_max > MAC_GAP_CYCLES)
      fail($sformatf(
           "output idle for %0d cycles with a frame waiting, over the %0d of a MAC",
           gap_max,
           MAC_GAP_CYCLES
           ));
    if (errors == 0) $display("TEST PASSED %s", test);
    else $display("TEST FAILED %s with %0d errors", test, errors);
    $finish;
  end

endmodule
