// Top-level testbench of the RedBox with port BFMs, reference model and scoreboard.
`include "crs_defs.vh"

module crs_tb;

  import crs_pcap_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam int LATENCY_TARGET = 96;
  localparam int PACE_LINE = 0;
  localparam int PACE_FULL = 1;
  localparam int READY_LINE = 0;
  localparam int READY_ALWAYS = 1;
  localparam int READY_RANDOM = 2;
  localparam int READY_NEVER = 3;
  localparam int READY_WIRE = 4;
  localparam int CLOCK_NS = 3;

  // ADDRESSES
  localparam bit [47:0] MCAST = 48'h01_00_5E_00_00_10;
  localparam bit [47:0] SUP_DA = 48'h01_15_4E_00_01_00;

  `include "crs_tb_harness.svh"

  // DIRECT DRIVE
  assign in_tdata    = src_tdata;
  assign in_tvalid   = src_tvalid;
  assign in_tlast    = src_tlast;
  assign in_tuser    = src_tuser;
  assign src_tready  = in_tready;
  assign sink_tvalid = out_tvalid;
  assign out_tready  = sink_tready;

  crs_ref_model u_model ();

  // INPUT MONITORS
  // Each accepted input beat goes to the model: the header at byte 23, the rest at tlast.
  // The port loop has a variable bound so that the model calls are not copied per port.
  bytes_t in_frame   [4];
  bit     in_started [4];
  int     port_count;

  initial port_count = 4;

  always @(posedge clk) begin
    u_model.now = cycle;
    for (int p = 0; p < port_count; p++) begin
      if (!rst_n) begin
        in_frame[p].delete();
        in_started[p] = 0;
      end else if (in_tvalid[p] && in_tready[p]) begin
        last_activity = cycle;
        if (!in_started[p]) begin
          in_started[p] = 1;
          u_model.frame_start(p, cycle);
        end
        in_frame[p].push_back(in_tdata[p]);
        if (in_frame[p].size() == 24) u_model.header(p, in_frame[p], cycle);
        if (in_tlast[p]) begin
          if (in_frame[p].size() < 24) u_model.runt(p);
          else u_model.eof(p, in_frame[p], in_tuser[p]);
          in_frame[p].delete();
          in_started[p] = 0;
        end
      end
      if (out_tvalid[p] && out_tready[p]) last_activity = cycle;
    end
  end

  // TEST STATE
  string outdir;
  int expect_queue_drops[4];  // exact queue drops per output, -1 when free
  bit require_queue_drops;
  bit irq_cleared;  // the test cleared interrupt status bits itself
  int frames_checked;

  // REGISTER TRACE
  bit trace_axil;

  initial trace_axil = $test$plusargs("trace_axil");

  always @(posedge clk) begin
    if (trace_axil && (axil_awvalid || axil_wvalid || axil_bvalid || axil_arvalid || axil_rvalid))
      $display(
          "%0d axil aw %0b/%0b w %0b/%0b b %0b/%0b ar %0b/%0b 0x%03h r %0b/%0b 0x%08h %0d",
          cycle,
          axil_awvalid,
          axil_awready,
          axil_wvalid,
          axil_wready,
          axil_bvalid,
          axil_bready,
          axil_arvalid,
          axil_arready,
          axil_araddr,
          axil_rvalid,
          axil_rready,
          axil_rdata,
          axil_rresp
      );
  end

  // PORT MODEL CONTROL
  function automatic void set_pace(int port, int pace, int gap = 0);
    case (port)
      0: g_port[0].u_source.set_pace(pace, gap);
      1: g_port[1].u_source.set_pace(pace, gap);
      2: g_port[2].u_source.set_pace(pace, gap);
      default: g_port[3].u_source.set_pace(pace, gap);
    endcase
  endfunction

  function automatic void set_ready(int port, int mode, int percent = 50);
    case (port)
      0: g_port[0].u_sink.set_mode(mode, percent);
      1: g_port[1].u_sink.set_mode(mode, percent);
      2: g_port[2].u_sink.set_mode(mode, percent);
      default: g_port[3].u_sink.set_mode(mode, percent);
    endcase
  endfunction

  function automatic int source_pending(int port);
    foreach (requests[i]) if (requests[i].port == port) return 1;
    case (port)
      0: return g_port[0].u_source.pending_length.size();
      1: return g_port[1].u_source.pending_length.size();
      2: return g_port[2].u_source.pending_length.size();
      default: return g_port[3].u_source.pending_length.size();
    endcase
  endfunction

  // Waits until every source is empty and nothing has moved for a while
  task automatic drain(int quiet = 1500);
    phase = "draining the sources";
    do @(posedge clk); while (!sources_idle());
    phase = "waiting for the outputs";
    do @(posedge clk); while (cycle - last_activity < longint'(quiet));
  endtask

  task automatic wait_source_idle(int port);
    do @(posedge clk); while (source_pending(port) != 0);
  endtask

  // FRAME BUILDING
  function automatic void put16(ref bytes_t data, input bit [15:0] value);
    /*verilator no_inline_task*/
    data.push_back(value[15:8]);
    data.push_back(value[7:0]);
  endfunction

  function automatic void put48(ref bytes_t data, input bit [47:0] value);
    /*verilator no_inline_task*/
    for (int i = 5; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic void poke16(ref bytes_t data, input int offset, input bit [15:0] value);
    /*verilator no_inline_task*/
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  // A frame of exactly length bytes. With tag set it carries an HSR tag whose
  // LSDU size is right unless lsdu_adjust is nonzero. The payload length field
  // of the predicted types matches the frame unless length_adjust is nonzero.
  function automatic bytes_t make_frame(
      bit [47:0] da, bit [47:0] sa, int length, bit [15:0] etype = 16'h0800, bit tag = 0,
      bit [15:0] seq = 0, bit lanid = 0, bit [2:0] netid = NET_ID, bit vlan = 0,
      bit [15:0] tci = 16'h6005, int lsdu_adjust = 0, int length_adjust = 0);
    /*verilator no_inline_task*/
    bytes_t data;
    int payload_at;
    int payload_length;
    bit [15:0] path_word;
    put48(data, da);
    put48(data, sa);
    if (vlan) begin
      put16(data, 16'h8100);
      put16(data, tci);
    end
    if (tag) begin
      path_word = {netid, lanid, 12'(length - 14 - (vlan ? 4 : 0) + lsdu_adjust)};
      put16(data, 16'h892F);
      put16(data, path_word);
      put16(data, seq);
    end
    if (etype < 16'h0600) etype = 16'(length - data.size() - 2 + length_adjust);
    put16(data, etype);
    payload_at = data.size();
    payload_length = length - payload_at;
    while (data.size() < length) data.push_back(8'($urandom));
    if (payload_length >= 8) begin
      case (etype)
        16'h0800: begin
          data[payload_at] = 8'h45;
          poke16(data, payload_at + 2, 16'(payload_length + length_adjust));
        end
        16'h86DD: begin
          data[payload_at] = 8'h60;
          poke16(data, payload_at + 4, 16'(payload_length - 40 + length_adjust));
        end
        16'h88B8, 16'h88BA: poke16(data, payload_at + 2, 16'(payload_length + length_adjust));
        16'h88F7: begin
          data[payload_at]   = 8'h00;
          data[payload_at+1] = 8'h02;
          poke16(data, payload_at + 2, 16'(payload_length + length_adjust));
        end
        16'h0806: begin
          poke16(data, payload_at, 16'h0001);
          poke16(data, payload_at + 2, 16'h0800);
          data[payload_at+4] = 8'h06;
          data[payload_at+5] = 8'h04;
        end
        16'h88FB: begin
          poke16(data, payload_at, 16'h0001);
          data[payload_at+4] = 8'd23;
          data[payload_at+5] = 8'd6;
          for (int i = 0; i < 6; i++) data[payload_at+6+i] = sa[8*(5-i)+:8];
          data[payload_at+12] = 8'd0;
          data[payload_at+13] = 8'd0;
          for (int i = payload_at + 14; i < length; i++) data[i] = 8'h00;
        end
        default: ;
      endcase
    end
    return data;
  endfunction

  // Ring frame from a ring node, tagged for the arrival port
  function automatic bytes_t ring_frame(int port, bit [47:0] da, bit [47:0] sa, bit [15:0] seq,
                                        int length = 60, bit [15:0] etype = 16'h0800, bit vlan = 0);
    /*verilator no_inline_task*/
    return make_frame(da, sa, length, etype, 1, seq, port == PORT_B, NET_ID, vlan);
  endfunction

  // The same frame as it travels the other way round the ring
  function automatic bytes_t twin_of(bytes_t data);
    /*verilator no_inline_task*/
    bytes_t copy;
    int at;
    copy = data;
    at = ({copy[12], copy[13]} == 16'h8100) ? 18 : 14;
    copy[at] = copy[at] ^ 8'h10;
    return copy;
  endfunction

  function automatic bit [47:0] node_mac(int index);
    /*verilator no_inline_task*/
    return 48'h0A_00_00_00_00_00 | 48'(index);
  endfunction

  function automatic bit [47:0] proxy_mac(int index);
    /*verilator no_inline_task*/
    return 48'h0C_00_00_00_00_00 | 48'(index);
  endfunction

  // REGISTER SETUP
  task automatic set_mode(bit ring_on, bit redbox_on);
    reg_write(`CRS_REG_MODE, {30'd0, redbox_on, ring_on});
    u_model.ring_on   = ring_on;
    u_model.redbox_on = redbox_on;
  endtask

  // Waits for the init walk and the end of the reboot interval
  task automatic wait_ready(int limit = 2000000);
    bit [31:0] status;
    longint start;
    start = cycle;
    phase = "waiting for STATUS";
    do begin
      reg_read(`CRS_REG_STATUS, status);
      if (first_status < 0) first_status = cycle - reset_release - 1;
      if (status[0] && init_seen < 0) init_seen = cycle - reset_release - 1;
      phase = $sformatf("waiting for STATUS, now 0x%0h", status);
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("STATUS stuck at 0x%0h", status));
        return;
      end
    end while (status[0] != 1'b1 || status[1] != 1'b0);
    u_model.reboot_active = 0;
    if (!walk_checked) check_walk();
  endtask

  // Configuration written in the first cycles after reset. The reboot interval
  // is shortened to zero ticks, which ends it at once. The tick keeps its reset
  // period, so the first supervision round comes 333,000 cycles after reset.
  task automatic configure(bit shorten_reboot = 1);
    reg_write(`CRS_REG_MAC_LO, OWN_MAC[31:0]);
    reg_write(`CRS_REG_MAC_HI, {16'd0, OWN_MAC[47:32]});
    reg_write(`CRS_REG_NET_ID, {29'd0, NET_ID});
    u_model.own_mac = OWN_MAC;
    u_model.net_id  = NET_ID;
    if (shorten_reboot) begin
      reg_write(`CRS_REG_REBOOT, 32'd0);
      wait_ready();
    end
  endtask

  // Every input offers a frame from the first cycle after reset: the rest of
  // the frame it was inside, or a new one. Both are discarded by the design.
  task automatic apply_reset(int length = 16);
    rst_n <= 1'b0;
    source_rst_n <= 1'b0;
    init_seen = -1;
    first_status = -1;
    walk_checked = 0;
    repeat (length) @(posedge clk);
    u_model.reset_state();
    g_port[0].u_source.drop_queued();
    g_port[1].u_source.drop_queued();
    g_port[2].u_source.drop_queued();
    g_port[3].u_source.drop_queued();
    for (int p = 0; p < port_count; p++)
      if (source_pending(p) == 0) send(p, make_frame(MCAST, node_mac(250), 60), 0, 0);
    @(posedge clk);
    source_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_release = cycle;
  endtask

  // Reset with the sources left running, so that every input holds a beat
  // with tvalid high for the whole reset. The reset starts in a cycle in which
  // every input offers a beat.
  task automatic apply_reset_held(int length);
    longint limit;
    limit = cycle + 4000;
    phase = "lining up the inputs for reset";
    do begin
      @(posedge clk);
      #1;
    end while (!(in_tvalid[0] && in_tvalid[1] && in_tvalid[2] && in_tvalid[3]) && cycle < limit);
    if (cycle >= limit) fail("the inputs never offered a beat in the same cycle");
    for (int p = 0; p < 4; p++)
      if (source_pending(p) == 0) fail($sformatf("input %0d was idle when reset came", p));
    reset_cycles_checked = 0;
    reset_held = 1;
    rst_n = 1'b0;
    init_seen = -1;
    first_status = -1;
    walk_checked = 0;
    repeat (length) @(posedge clk);
    u_model.reset_state();
    g_port[0].u_source.drop_queued();
    g_port[1].u_source.drop_queued();
    g_port[2].u_source.drop_queued();
    g_port[3].u_source.drop_queued();
    #1;
    rst_n = 1'b1;
    reset_release = cycle - 1;
    reset_held = 0;
    if (reset_cycles_checked != length)
      fail($sformatf("%0d reset cycles checked, %0d applied", reset_cycles_checked, length));
  endtask

  // RESET CYCLE CHECK
  int reset_cycles_checked;
  bit reset_held;

  initial reset_held = 0;

  always @(posedge clk) begin
    if (!rst_n && reset_held) begin
      reset_cycles_checked++;
      for (int p = 0; p < 4; p++) begin
        if (in_tready[p] !== 1'b0)
          fail($sformatf("input %0d tready high in reset cycle %0d", p, reset_cycles_checked));
        if (out_tvalid[p] !== 1'b0)
          fail($sformatf("output %0d tvalid high in reset cycle %0d", p, reset_cycles_checked));
        if (in_tvalid[p] !== 1'b1)
          fail($sformatf("input %0d dropped tvalid in reset cycle %0d", p, reset_cycles_checked));
      end
      if (axil_bvalid !== 1'b0 || axil_rvalid !== 1'b0)
        fail($sformatf("AXI4-Lite response in reset cycle %0d", reset_cycles_checked));
    end
  end

  // INIT WALK TIMING
  // Cycles are counted from the first cycle out of reset, which ends at the
  // edge after the release.
  localparam longint WALK_MIN = 256;
  localparam longint WALK_MAX = 300;

  longint reset_release;
  longint ready_rise    [4];
  longint init_seen;
  bit     walk_checked;
  longint first_status;

  always @(posedge clk) begin
    for (int p = 0; p < port_count; p++) begin
      if (!rst_n) ready_rise[p] = -1;
      else if (in_tready[p] && ready_rise[p] < 0) ready_rise[p] = cycle - reset_release - 1;
    end
  end

  task automatic check_walk();
    walk_checked = 1;
    while (cycle - reset_release < WALK_MAX + 2) @(posedge clk);
    $display("init walk: tready rose %0d %0d %0d %0d cycles after reset, init_done read at %0d",
             ready_rise[0], ready_rise[1], ready_rise[2], ready_rise[3], init_seen);
    for (int p = 0; p < 4; p++)
      if (ready_rise[p] < WALK_MIN || ready_rise[p] > WALK_MAX)
        fail($sformatf("input %0d tready rose %0d cycles after reset", p, ready_rise[p]));
    if (init_seen < WALK_MIN || (first_status < WALK_MIN && init_seen > WALK_MAX + 4))
      fail($sformatf("STATUS.init_done first read as set %0d cycles after reset", init_seen));
  endtask

  task automatic bring_up(bit shorten_reboot = 1);
    apply_reset();
    configure(shorten_reboot);
    wait_source_idle(0);
    wait_source_idle(1);
    wait_source_idle(2);
    wait_source_idle(3);
  endtask

  // SCOREBOARD
  function automatic string show(bytes_t data);
    /*verilator no_inline_task*/
    string text;
    text = $sformatf("%0d bytes", data.size());
    for (int i = 0; i < data.size() && i < 26; i++) text = {text, $sformatf(" %02h", data[i])};
    return text;
  endfunction

  function automatic int first_difference(bytes_t left, bytes_t right);
    /*verilator no_inline_task*/
    for (int i = 0; i < left.size() && i < right.size(); i++) if (left[i] != right[i]) return i;
    return left.size() < right.size() ? left.size() : right.size();
  endfunction

  // Matches every received frame against the model in arrival order
  function automatic void match_port(int port, bytes_t frames[$], bit errors[$], longint firsts[$],
                                     int epochs[$]);
    int last_index[8];  // per input and class
    bit group_done[int];
    int found;
    int nearest;
    int nearest_difference;
    int order;
    for (int s = 0; s < 8; s++) last_index[s] = -1;
    foreach (u_model.items[i])
    if (u_model.items[i].matched && u_model.items[i].group != 0)
      group_done[u_model.items[i].group] = 1;
    foreach (frames[f]) begin
      found = -1;
      nearest = -1;
      nearest_difference = -1;
      foreach (u_model.items[i]) begin
        if (u_model.items[i].matched || u_model.items[i].out_port != port) continue;
        if (u_model.items[i].epoch != epochs[f]) continue;
        if (u_model.items[i].group != 0 && group_done.exists(u_model.items[i].group)) continue;
        if (u_model.item_matches(i, frames[f], errors[f])) begin
          found = i;
          break;
        end
        if (u_model.items[i].data.size() == frames[f].size() && first_difference(
                u_model.items[i].data, frames[f]
            ) > nearest_difference) begin
          nearest = i;
          nearest_difference = first_difference(u_model.items[i].data, frames[f]);
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "port %0d frame %0d not predicted (tuser %0d): %s", port, f, errors[f], show(frames[f])
             ));
        if (nearest >= 0)
          $display(
              "  nearest prediction differs at byte %0d (tuser %0d): %s",
              nearest_difference,
              u_model.items[nearest].error,
              show(
                  u_model.items[nearest].data
              )
          );
        continue;
      end
      u_model.items[found].matched   = 1;
      u_model.items[found].out_first = firsts[f];
      frames_checked++;
      if (u_model.items[found].group != 0) begin
        group_done[u_model.items[found].group] = 1;
        if (u_model.items[found].epoch == u_model.resets)
          u_model.count_group_tx(port, u_model.items[found].error);
      end
      order = 2 * u_model.items[found].src_port + u_model.items[found].express;
      if (found < last_index[order])
        fail(
            $sformatf(
            "port %0d frame %0d from input %0d out of order", port, f, u_model.items[found].src_port
            ));
      last_index[order] = found;
    end
  endfunction

  function automatic void collect(int port, output bytes_t frames[$], output bit errors[$],
                                  output longint firsts[$], output int epochs[$]);
    bytes_t frame;
    bytes_t all_bytes;
    int lengths[$];
    int offset;

    // A generate instance takes only a constant index, so each sink is copied by name.
    case (port)
      0: begin
        all_bytes = g_port[0].u_sink.frame_bytes;
        lengths   = g_port[0].u_sink.frame_length;
        errors    = g_port[0].u_sink.frame_error;
        firsts    = g_port[0].u_sink.frame_first_cycle;
        epochs    = g_port[0].u_sink.frame_epoch;
      end
      1: begin
        all_bytes = g_port[1].u_sink.frame_bytes;
        lengths   = g_port[1].u_sink.frame_length;
        errors    = g_port[1].u_sink.frame_error;
        firsts    = g_port[1].u_sink.frame_first_cycle;
        epochs    = g_port[1].u_sink.frame_epoch;
      end
      2: begin
        all_bytes = g_port[2].u_sink.frame_bytes;
        lengths   = g_port[2].u_sink.frame_length;
        errors    = g_port[2].u_sink.frame_error;
        firsts    = g_port[2].u_sink.frame_first_cycle;
        epochs    = g_port[2].u_sink.frame_epoch;
      end
      default: begin
        all_bytes = g_port[3].u_sink.frame_bytes;
        lengths   = g_port[3].u_sink.frame_length;
        errors    = g_port[3].u_sink.frame_error;
        firsts    = g_port[3].u_sink.frame_first_cycle;
        epochs    = g_port[3].u_sink.frame_epoch;
      end
    endcase

    frames.delete();
    offset = 0;
    foreach (lengths[f]) begin
      frame = all_bytes[offset:offset+lengths[f]-1];
      offset += lengths[f];
      frames.push_back(frame);
    end
  endfunction

  // LATENCY REPORT
  // A test that sweeps the arrival phases lists the cycle from which each phase runs, in order.
  // Phase 0 is the first of the list, or every frame when there is none.
  longint        arrival_phase_from [$];
  string         arrival_phase_name [$];
  int            latency_worst      [string];
  int            latency_worst_phase[string];
  int            latency_present    [string];
  bit     [63:0] latency_phases     [string];  // arrival phases seen, one bit each

  function automatic int arrival_phase_of(longint first);
    int found;
    found = 0;
    foreach (arrival_phase_from[p]) if (arrival_phase_from[p] <= first) found = p;
    return found;
  endfunction

  function automatic void note_latency(string key, int latency, int arrival);
    if (!latency_worst.exists(key) || latency > latency_worst[key]) begin
      latency_worst[key] = latency;
      latency_worst_phase[key] = arrival;
    end
    if (arrival == 0 && (!latency_present.exists(key) || latency > latency_present[key]))
      latency_present[key] = latency;
    if (!latency_phases.exists(key)) latency_phases[key] = 0;
    latency_phases[key][arrival] = 1'b1;
  endfunction

  function automatic void check_latency();
    string key;
    int latency;
    int arrival;
    foreach (u_model.items[i]) begin
      if (!u_model.items[i].matched || !u_model.items[i].latency) continue;
      if (u_model.items[i].epoch != u_model.resets) continue;
      latency = int'(u_model.items[i].out_first - u_model.items[i].in_first);
      arrival = arrival_phase_of(u_model.items[i].in_first);
      // Held frames wait for their end, so their figure is given per output length
      key = {
        u_model.items[i].path,
        " ",
        u_model.items[i].held ? "held_" : "",
        u_model.items[i].kind,
        u_model.items[i].held ? $sformatf("_%0dB", u_model.items[i].data.size()) : ""
      };
      note_latency(key, latency, arrival);
      if (!u_model.items[i].held)
        note_latency({u_model.items[i].path, " cut_through"}, latency, arrival);
      if (!u_model.items[i].held && latency > LATENCY_TARGET &&
          (u_model.items[i].path == "ring_ring" || u_model.items[i].path == "ring_inter" ||
           u_model.items[i].path == "ring_host" || u_model.items[i].path == "inter_ring"))
        fail($sformatf(
             "latency %s of %0d cycles over %0d (input byte 0 at cycle %0d, %s)",
             key,
             latency,
             LATENCY_TARGET,
             u_model.items[i].in_first,
             arrival_phase_name.size() != 0 ? arrival_phase_name[arrival] : "one phase"
             ));
    end

    foreach (latency_worst[key]) begin
      string path;
      string kind;
      string worst_at;
      int space;
      int measured;
      space = 0;
      for (int c = 0; c < key.len(); c++) if (key[c] == " ") space = c;
      path = key.substr(0, space - 1);
      kind = key.substr(space + 1, key.len() - 1);
      worst_at = arrival_phase_name.size() != 0 ? arrival_phase_name[latency_worst_phase[key]] :
          "one phase";
      $display("LATENCY %s %s worst=%0d (%s) phase0=%0d target=%0d", path, kind, latency_worst[key],
               worst_at, latency_present.exists(key) ? latency_present[key] : -1, LATENCY_TARGET);

      // Every kind must have been measured at every phase of the sweep
      measured = $countones(latency_phases[key]);
      if (arrival_phase_from.size() != 0 && measured != arrival_phase_from.size())
        fail($sformatf(
             "latency %s measured at %0d of %0d arrival phases",
             key,
             measured,
             arrival_phase_from.size()
             ));
    end
  endfunction

  // COUNTERS
  string counter_names[int];

  initial begin
    string port_counters[16];
    string out_counters [ 8];
    port_counters = '{
        "RX_FRAMES",
        "RX_BAD_FCS",
        "RX_SIZE_ERR",
        "RX_RUNT",
        "RX_TRUNC",
        "RX_BAD_PATH",
        "RX_UNTAGGED",
        "CLS_DROP",
        "RX_OWN",
        "DUP_FWD",
        "DUP_INTER",
        "DUP_HOST",
        "MODE_DROP",
        "SA_DROP",
        "LOCAL_DROP",
        "REBOOT_DROP"
    };
    out_counters = '{
        "TX_FRAMES",
        "TX_ERR",
        "DROP_EXPRESS",
        "DROP_NORMAL",
        "DROP_HELD_ERR",
        "PRED_MISMATCH",
        "RESERVED6",
        "RESERVED7"
    };
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < 16; k++)
      counter_names[16*p+k] = $sformatf("%s[%0d]", port_counters[k], p);
      for (int k = 0; k < 8; k++)
      counter_names[64+8*p+k] = $sformatf("%s[%0d]", out_counters[k], p);
    end
    counter_names[96]  = "BEHIND";
    counter_names[97]  = "TWIN_LOSS";
    counter_names[98]  = "STASH_OVF";
    counter_names[99]  = "NODE_REFUSED";
    counter_names[100] = "PROXY_REFUSED";
    counter_names[101] = "NO_TARGET";
    counter_names[102] = "SUP_TX";
    counter_names[103] = "SUP_RX";
    for (int n = 104; n < 112; n++) counter_names[n] = $sformatf("RESERVED%0d", n);
  end

  task automatic check_counters(int missing[4], int missing_error[4]);
    bit [31:0] value;
    bit [31:0] seen[112];
    int unsigned expected[112];
    for (int n = 0; n < 112; n++) begin
      reg_read(12'(`CRS_REG_COUNTER + 4 * n), value);
      seen[n] = value;
      expected[n] = u_model.count[n];
    end
    for (int e = 0; e < 4; e++) begin
      expected[64+8*e+0] -= missing[e];
      expected[64+8*e+1] -= missing_error[e];
      expected[64+8*e+3] += missing[e];
      if (expect_queue_drops[e] >= 0 && missing[e] != expect_queue_drops[e])
        fail($sformatf(
             "port %0d lost %0d frames in its queue, %0d expected",
             e,
             missing[e],
             expect_queue_drops[e]
             ));
    end
    check_interrupts(expected);
    // A held frame with an error is counted at admission if its queue was full
    for (int e = 0; e < 4; e++) begin
      if (u_model.held_error_free[e] == 0) continue;
      if (seen[64+8*e+3] + seen[64+8*e+4] != expected[64+8*e+3] + expected[64+8*e+4] ||
          seen[64+8*e+4] > expected[64+8*e+4] ||
          seen[64+8*e+4] + u_model.held_error_free[e] < expected[64+8*e+4])
        fail($sformatf(
             "port %0d DROP_NORMAL %0d and DROP_HELD_ERR %0d, model %0d and %0d",
             e,
             seen[64+8*e+3],
             seen[64+8*e+4],
             expected[64+8*e+3],
             expected[64+8*e+4]
             ));
      seen[64+8*e+3] = expected[64+8*e+3];
      seen[64+8*e+4] = expected[64+8*e+4];
    end
    for (int n = 0; n < 112; n++) begin
      if (u_model.dup_race && n < 32 && (n % 16) >= 9 && (n % 16) <= 11) begin
        if (n >= 16) continue;
        if (seen[n] + seen[n+16] != expected[n] + expected[n+16])
          fail($sformatf(
               "%s + %s = %0d, model %0d",
               counter_names[n],
               counter_names[n+16],
               seen[n] + seen[n+16],
               expected[n] + expected[n+16]
               ));
        continue;
      end
      if (seen[n] != expected[n])
        fail($sformatf("counter %0d %s = %0d, model %0d", n, counter_names[n], seen[n], expected[n]
             ));
    end
  endtask

  // Interrupt status follows from the counters, with every enable clear
  task automatic check_interrupts(int unsigned expected[112]);
    bit [31:0] status;
    bit [`CRS_IRQ_W-1:0] wanted;
    wanted = 0;
    wanted[`CRS_IRQ_TWIN_LOSS] = expected[96+`CRS_EV_TWIN_LOSS] != 0;
    wanted[`CRS_IRQ_STASH_OVF] = expected[96+`CRS_EV_STASH_OVF] != 0;
    wanted[`CRS_IRQ_NODE_REFUSED] = expected[96+`CRS_EV_NODE_REFUSED] != 0;
    wanted[`CRS_IRQ_PROXY_REFUSED] = expected[96+`CRS_EV_PROXY_REFUSED] != 0;
    wanted[`CRS_IRQ_INIT_DONE] = 1;
    wanted[`CRS_IRQ_POLICER_DROP] = u_model.policed_total != 0;
    for (int p = 0; p < 4; p++) begin
      if (expected[64+8*p+`CRS_EV_DROP_EXPRESS] != 0 || expected[64+8*p+`CRS_EV_DROP_NORMAL] != 0)
        wanted[`CRS_IRQ_QUEUE_DROP] = 1;
      if (expected[16 * p + `CRS_EV_RX_BAD_FCS] != 0 || expected[16 * p + `CRS_EV_RX_SIZE_ERR] != 0 ||
          expected[16 * p + `CRS_EV_RX_TRUNC] != 0)
        wanted[`CRS_IRQ_RX_ERROR] = 1;
      if (expected[16*p+`CRS_EV_SA_DROP] != 0) wanted[`CRS_IRQ_SA_DROP] = 1;
      if (expected[64+8*p+`CRS_EV_PRED_MISMATCH] != 0) wanted[`CRS_IRQ_PRED_MISMATCH] = 1;
    end
    wanted[`CRS_IRQ_BEHIND] = expected[96+`CRS_EV_BEHIND] != 0;
    reg_read(`CRS_REG_IRQ_STATUS, status);
    if (!irq_cleared && status != 32'(wanted))
      fail($sformatf("IRQ_STATUS 0x%03h, model 0x%03h", status, wanted));
    if (irq) fail("irq high with every enable clear");
  endtask

  // PCAP OUTPUT
  // One pcap per output, and frames sent with tuser set in a separate .err.pcap.
  // The expect file gives the frame count of each, so an empty file is no error.
  function automatic void write_pcaps();
    string names[4];
    string name;
    bytes_t frames[$];
    bit errors[$];
    longint firsts[$];
    int epochs[$];
    int handle;
    int expect_file;
    int count;
    int supervision;
    names = '{"ring_a", "ring_b", "inter", "host"};
    if (outdir == "") return;
    expect_file = $fopen({outdir, "/pcap_expect.txt"}, "w");
    if (expect_file == 0) begin
      fail({"cannot create ", outdir, "/pcap_expect.txt"});
      return;
    end
    $fdisplay(expect_file, "own %012h", u_model.own_mac);
    for (int p = 0; p < port_count; p++) begin
      collect(p, frames, errors, firsts, epochs);
      for (int marked = 0; marked < 2; marked++) begin
        name   = {names[p], marked != 0 ? ".err" : "", ".pcap"};
        handle = pcap_create({outdir, "/", name});
        if (handle == 0) begin
          fail(pcap_error);
          continue;
        end
        count = 0;
        supervision = 0;
        foreach (frames[f]) begin
          if (errors[f] != marked[0]) continue;
          pcap_put(handle, frames[f], 64'(firsts[f]) * CLOCK_NS);
          count++;
          if (p < 2 && tagged_supervision(frames[f])) supervision++;
        end
        pcap_close(handle);
        if (p < 2 && marked == 0)
          $fdisplay(expect_file, "%s %0d ring %0d", name, count, supervision);
        else $fdisplay(expect_file, "%s %0d", name, count);
      end
    end
    $fclose(expect_file);
  endfunction

  // END OF TEST
  task automatic finish_test();
    bytes_t frames[$];
    bit errors[$];
    longint firsts[$];
    int epochs[$];
    int missing[4];
    int missing_error[4];
    int group_seen[int];

    drain();

    for (int p = 0; p < port_count; p++) begin
      collect(p, frames, errors, firsts, epochs);
      sup_take(p, frames, errors, firsts, epochs);
      match_port(p, frames, errors, firsts, epochs);
    end
    sup_check();

    for (int e = 0; e < 4; e++) begin
      missing[e] = 0;
      missing_error[e] = 0;
    end
    foreach (u_model.items[i]) begin
      if (u_model.items[i].group != 0) begin
        if (!group_seen.exists(u_model.items[i].group)) group_seen[u_model.items[i].group] = 0;
        if (u_model.items[i].matched) group_seen[u_model.items[i].group]++;
      end
    end
    foreach (u_model.items[i]) begin
      if (u_model.items[i].matched) continue;
      if (u_model.items[i].group != 0) begin
        if (group_seen[u_model.items[i].group] == 0) begin
          fail($sformatf(
               "twin race: neither copy forwarded to port %0d: %s",
               u_model.items[i].out_port,
               show(
                   u_model.items[i].data
               )
               ));
          group_seen[u_model.items[i].group] = -1;
        end
        continue;
      end
      if (u_model.items[i].epoch != u_model.resets) continue;
      if (u_model.items[i].either != 0) continue;
      if (!u_model.items[i].optional) begin
        fail($sformatf(
             "port %0d missing frame from input %0d (tuser %0d): %s",
             u_model.items[i].out_port,
             u_model.items[i].src_port,
             u_model.items[i].error,
             show(
                 u_model.items[i].data
             )
             ));
        continue;
      end
      if (u_model.items[i].express) begin
        u_model.express_refused(u_model.items[i].out_port, u_model.items[i].error);
        continue;
      end
      missing[u_model.items[i].out_port]++;
      if (u_model.items[i].error) missing_error[u_model.items[i].out_port]++;
    end

    resolve_eithers();
    if (u_model.age_ambiguous != 0)
      fail($sformatf("%0d table lookups fell within a tick of a forget time", u_model.age_ambiguous
           ));

    $display("queue drops at outputs A, B, interlink, host: %0d %0d %0d %0d", missing[0],
             missing[1], missing[2], missing[3]);
    if (require_queue_drops && missing[0] + missing[1] + missing[2] + missing[3] == 0)
      fail("no queue filled up");
    check_counters(missing, missing_error);
    if (classifier_checks) check_classifier();
    check_bounds();
    check_express_worst();
    check_latency();

    for (int p = 0; p < 4; p++) begin
      case (p)
        0:
        check_sink(0, g_port[0].u_sink.protocol_errors, g_port[0].u_sink.first_protocol_error,
                   g_port[0].u_sink.markers_seen, g_port[0].u_sink.beats_before_marker);
        1:
        check_sink(1, g_port[1].u_sink.protocol_errors, g_port[1].u_sink.first_protocol_error,
                   g_port[1].u_sink.markers_seen, g_port[1].u_sink.beats_before_marker);
        2:
        check_sink(2, g_port[2].u_sink.protocol_errors, g_port[2].u_sink.first_protocol_error,
                   g_port[2].u_sink.markers_seen, g_port[2].u_sink.beats_before_marker);
        default:
        check_sink(3, g_port[3].u_sink.protocol_errors, g_port[3].u_sink.first_protocol_error,
                   g_port[3].u_sink.markers_seen, g_port[3].u_sink.beats_before_marker);
      endcase
    end
    if (u_axil.response_errors != 0) fail(u_axil.first_response_error);
    if (frames_checked == 0) fail("no frame was checked");

    write_pcaps();
    $display("frames checked %0d, cycles %0d", frames_checked, cycle);
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %s", test_name, first_failure);
    $finish(0);
  endtask

  // MODE RACE OUTCOMES
  // A frame decided while MODE changed must show exactly the outputs of one of
  // its two decisions. Its counters follow the decision that was taken.
  function automatic void resolve_eithers();
    bit [3:0] seen[int];
    int old_count;
    int police_count;
    int police_dropped;
    old_count = 0;
    police_count = 0;
    police_dropped = 0;
    foreach (u_model.items[i]) begin
      if (u_model.items[i].either == 0 || u_model.items[i].epoch != u_model.resets) continue;
      if (!seen.exists(u_model.items[i].either)) seen[u_model.items[i].either] = 0;
      if (u_model.items[i].matched) begin
        seen[u_model.items[i].either][u_model.items[i].out_port] = 1'b1;
        u_model.count_group_tx(u_model.items[i].out_port, u_model.items[i].error);
      end
    end
    foreach (u_model.eithers[e]) begin
      bit [3:0] outputs;
      outputs = seen.exists(e + 1) ? seen[e+1] : 4'b0000;
      if (outputs == u_model.eithers[e].new_mask) begin
        if (u_model.eithers[e].new_drop)
          u_model.count[16*u_model.eithers[e].port+`CRS_EV_MODE_DROP]++;
      end else if (outputs == u_model.eithers[e].alt_mask) begin
        if (u_model.eithers[e].police) begin
          police_dropped++;
          u_model.police_open_dropped(e);
        end else old_count++;
        if (u_model.eithers[e].alt_drop)
          u_model.count[16*u_model.eithers[e].port+`CRS_EV_MODE_DROP]++;
      end else begin
        fail($sformatf(
             "frame from input %0d in a mode race left on outputs %04b, old mode %04b, new %04b",
             u_model.eithers[e].port,
             outputs,
             u_model.eithers[e].alt_mask,
             u_model.eithers[e].new_mask
             ));
      end
    end
    foreach (u_model.eithers[e]) if (u_model.eithers[e].police) police_count++;
    if (police_count != 0)
      $display("open policer checks: %0d frames, %0d of them dropped", police_count, police_dropped);
    if (u_model.eithers.size() != police_count)
      $display(
          "mode race: %0d frames decided either way, %0d of them under the old mode",
          u_model.eithers.size() - police_count,
          old_count
      );
  endfunction

  function automatic void check_sink(int port, int errors, string first, int markers,
                                     int early_beats);
    if (errors != 0) fail($sformatf("port %0d stream protocol: %s", port, first));
    if (markers != u_model.resets)
      fail($sformatf(
           "port %0d sent %0d reset markers after %0d resets", port, markers, u_model.resets));
    if (early_beats != 0)
      fail($sformatf("port %0d sent %0d beats before its reset marker", port, early_beats));
  endfunction

  `include "crs_firmware.svh"
  `include "crs_tb_registers.svh"
  `include "crs_tb_tests.svh"
  `include "crs_tb_supervision.svh"
  `include "crs_tb_infra.svh"
  `include "crs_tb_classifier.svh"
  `include "crs_tb_tables.svh"
  `include "crs_tb_coverage.svh"
  `include "crs_tb_counters.svh"
  `include "crs_tb_corners.svh"
  `include "crs_tb_walk.svh"
  `include "crs_tb_bounds.svh"
  `include "crs_tb_placement.svh"
  `include "crs_tb_express_worst.svh"
  `include "crs_tb_sweep.svh"
  `include "crs_tb_host.svh"
  `include "crs_tb_short_pred.svh"
  `include "crs_tb_pred_edges.svh"

  // TEST SELECTION
  // Each group of tests is started from an initial block of its own. Verilator inlines every task
  // a coroutine calls, so one dispatcher for all tests made a single C++ function too large to
  // compile in reasonable time.
  localparam int TEST_GROUPS = 15;
  bit test_started;
  bit test_done;
  int test_missed;

  `define CRS_TB_TEST_GROUP(name, runner) \
  initial begin : name \
    bit found; \
    wait (test_started); \
    runner(test_name, found); \
    if (found) test_done = 1; \
    else test_missed++; \
  end

  `CRS_TB_TEST_GROUP(g_group_tests, run_test)
  `CRS_TB_TEST_GROUP(g_group_classifier, run_classifier_test)
  `CRS_TB_TEST_GROUP(g_group_supervision, run_supervision_test)
  `CRS_TB_TEST_GROUP(g_group_tables, run_table_test)
  `CRS_TB_TEST_GROUP(g_group_coverage, run_coverage_test)
  `CRS_TB_TEST_GROUP(g_group_counters, run_counter_test)
  `CRS_TB_TEST_GROUP(g_group_corners, run_corner_test)
  `CRS_TB_TEST_GROUP(g_group_walk, run_walk_test)
  `CRS_TB_TEST_GROUP(g_group_bounds, run_bound_test)
  `CRS_TB_TEST_GROUP(g_group_infra, run_infra_test)
  `CRS_TB_TEST_GROUP(g_group_placement, run_placement_test)
  `CRS_TB_TEST_GROUP(g_group_express, run_express_test)
  `CRS_TB_TEST_GROUP(g_group_sweep, run_sweep_test)
  `CRS_TB_TEST_GROUP(g_group_host, run_host_test)
  `CRS_TB_TEST_GROUP(g_group_pred, run_pred_test)
  `undef CRS_TB_TEST_GROUP

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    void'($urandom(seed));
    failures = 0;
    frames_checked = 0;
    require_queue_drops = 0;
    irq_cleared = 0;
    for (int e = 0; e < 4; e++) expect_queue_drops[e] = -1;
    $display("test %s seed %0d", test_name, seed);
    phase = "reset";
    if (test_name == "registers" || test_name == "reboot_interval" ||
        test_name == "register_header")
      apply_reset();
    else bring_up();
    phase = "test";
    test_started = 1;
    wait (test_done || test_missed == TEST_GROUPS);
    if (!test_done) fail("no such test");
    phase = "final checks";
    finish_test();
  end

endmodule
