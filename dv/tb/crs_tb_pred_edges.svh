// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// FRAMES SHORTER THAN THEIR PREDICTION
// Besides the model check at the end, each frame sent here is checked as soon as its outputs are
// quiet, against the output that Egress editing and Egress queues give for it, worked out below
// from the frame as sent. The first sequence number of a source is taken as it comes, because a
// supervision round may take numbers of this node at a time the specification leaves open, and
// the model checks it within that freedom. Every later frame of the source must follow it by one.
// Our supervision frames enter at the host input and leave a ring output in order with the host
// frames, so each one seen in between adds one to the step of this node's own frames.
localparam bit [47:0] EDGE_PROXY = 48'h0C_00_00_00_0E_01;
localparam bit [47:0] EDGE_DA = 48'h0E_00_00_00_0E_02;  // unknown unicast
localparam bit [15:0] EDGE_LENGTH_TYPE = 16'h0000;  // stands for an 802.3 length field
localparam int EDGE_TYPES = 7;
localparam int EDGE_MAX_PREDICTION = 1536;
localparam int EDGE_SIGMA = 925;
localparam int EDGE_RHO = 328;  // 0.005 byte per cycle
localparam int EDGE_BOUND_INTER = 12;
localparam int EDGE_BOUND_RING = 8;

typedef struct {
  int        port;
  bytes_t    data;
  bit        error;
  bit        matched;
  string     name;
  bit [47:0] source;
  int        seq_at;     // offset of an inserted sequence number, else -1
  int        seq_index;  // frames of that source to A and B before this one
} edge_item_t;

edge_item_t edge_items[$];
bit edge_source[bit [47:0]];  // SAs whose frames are checked here
int edge_seq[bit [47:0]];  // frames of each source sent to A and B so far
bit [15:0] edge_seq_base[bit [47:0]];  // sequence number of each source's first frame
int edge_rounds_seen[4];  // our supervision frames at each output since edge_start
int edge_checked[4];  // output frames already looked at
int edge_mismatch[4];  // PRED_MISMATCH expected since edge_start
int edge_errors[4];  // TX_ERR expected since edge_start
bit [31:0] edge_mismatch_base[4];
bit [31:0] edge_errors_base[4];
int edge_kept[2];  // bytes that the pages of one maximum frame keep, normal and express
longint edge_next;  // start of the next spaced frame
int edge_compared;

function automatic bit [15:0] edge_type(int index);
  bit [15:0] types[EDGE_TYPES];
  types = '{16'h0800, 16'h86DD, 16'h0806, 16'h88B8, 16'h88BA, 16'h88F7, EDGE_LENGTH_TYPE};
  return types[index];
endfunction

function automatic string edge_type_name(bit [15:0] etype);
  case (etype)
    16'h0800: return "IPv4";
    16'h86DD: return "IPv6";
    16'h0806: return "ARP";
    16'h88B8: return "GOOSE";
    16'h88BA: return "SV";
    16'h88F7: return "PTP";
    EDGE_LENGTH_TYPE: return "802.3";
    default: return $sformatf("0x%04h", etype);
  endcase
endfunction

// Pages of one maximum frame less the descriptor word, as Egress queues reserves them
function automatic int edge_kept_bytes(int maximum);
  return 64 * ((4 + (maximum + 3) / 4 * 4 + 63) / 64) - 4;
endfunction

// FRAME BUILDING
// The length field is set so that h plus it (plus 40 for IPv6) is raw, the sum that Length
// prediction floors at 60. ARP ignores raw.
function automatic bytes_t edge_frame(bit [47:0] da, bit [47:0] sa, int length, bit [15:0] etype,
                                      bit vlan, int raw);
  bytes_t data;
  int h;
  h = vlan ? 18 : 14;
  put48(data, da);
  put48(data, sa);
  if (vlan) begin
    put16(data, 16'h8100);
    put16(data, 16'h6005);
  end
  put16(data, etype == EDGE_LENGTH_TYPE ? 16'(raw - h) : etype);
  while (data.size() < length) data.push_back(8'($urandom));
  case (etype)
    16'h0800: begin
      data[h] = 8'h45;
      poke16(data, h + 2, 16'(raw - h));
    end
    16'h86DD: begin
      data[h] = 8'h60;
      poke16(data, h + 4, 16'(raw - h - 40));
    end
    16'h0806: begin
      poke16(data, h, 16'h0001);
      poke16(data, h + 2, 16'h0800);
    end
    16'h88B8, 16'h88BA: poke16(data, h + 2, 16'(raw - h));
    16'h88F7: begin
      data[h+1] = 8'h02;
      poke16(data, h + 2, 16'(raw - h));
    end
    default: ;
  endcase
  return data;
endfunction

// EXPECTED OUTPUTS
// Predicted length from the parse window, 0 when unknown
function automatic int edge_prediction(bytes_t frame);
  int h;
  int raw;
  bit [15:0] etype;
  h = {frame[12], frame[13]} == 16'h8100 ? 18 : 14;
  etype = {frame[h-2], frame[h-1]};
  case (etype)
    16'h0800: raw = h + int'({frame[h+2], frame[h+3]});
    16'h86DD: raw = h + 40 + int'({frame[h+4], frame[h+5]});
    16'h0806: raw = h + 28;
    16'h88B8, 16'h88BA, 16'h88F7: raw = h + int'({frame[h+2], frame[h+3]});
    default: begin
      if (etype >= 16'h0600) return 0;
      raw = h + int'(etype);
    end
  endcase
  if (raw > EDGE_MAX_PREDICTION) return 0;
  return raw < 60 ? 60 : raw;
endfunction

function automatic bytes_t edge_padded(bytes_t frame, int keep);
  bytes_t body;
  for (int i = 0; i < keep; i++) body.push_back(frame[i]);
  while (body.size() < 60) body.push_back(8'h00);
  return body;
endfunction

// The first keep bytes, padded to 60, with a tag after SA or the VLAN tag whose LSDU size is that
// of a frame of described bytes
function automatic bytes_t edge_tagged(bytes_t frame, int keep, int out_port, int seq,
                                       int described);
  bytes_t body;
  bytes_t result;
  int at;
  bit [15:0] path_word;
  at = {frame[12], frame[13]} == 16'h8100 ? 16 : 12;
  path_word = {NET_ID, out_port == PORT_B, 12'(described + 6 - (at + 2))};
  body = edge_padded(frame, keep);
  foreach (body[i]) begin
    if (i == at) begin
      put16(result, 16'h892F);
      put16(result, path_word);
      put16(result, 16'(seq));
    end
    result.push_back(body[i]);
  end
  return result;
endfunction

function automatic bytes_t edge_untagged(bytes_t frame);
  bytes_t result;
  int at;
  at = {frame[12], frame[13]} == 16'h8100 ? 16 : 12;
  foreach (frame[i]) if (i < at || i >= at + 6) result.push_back(frame[i]);
  while (result.size() < 60) result.push_back(8'h00);
  return result;
endfunction

function automatic void edge_add(int port, bytes_t data, bit error, string name,
                                  bit [47:0] source = 0, int seq_index = -1);
  edge_item_t item;
  item.port = port;
  item.data = data;
  item.error = error;
  item.matched = 0;
  item.name = name;
  item.source = source;
  item.seq_at = -1;
  item.seq_index = seq_index;
  if (seq_index >= 0) item.seq_at = ({data[12], data[13]} == 16'h8100 ? 16 : 12) + 4;
  edge_items.push_back(item);
  if (error) edge_errors[port]++;
endfunction

// Outputs of an interlink frame. The class decides the bytes kept, and outputs are those the
// decision gives (A and B for unicast, the host too for multicast).
function automatic void edge_expect_inter(bytes_t frame, bit bad_fcs, bit express,
                                          bit [3:0] outputs, string name);
  bit [47:0] source;
  int seq;
  int length;
  int padded;
  int predicted;
  int kept;
  source = mac_at_bytes(frame, 6);
  length = frame.size();
  padded = length < 60 ? 60 : length;
  predicted = edge_prediction(frame);
  kept = edge_kept[express];
  if (!edge_seq.exists(source)) edge_seq[source] = 0;
  seq = edge_seq[source];
  if (outputs[1:0] != 0) edge_seq[source]++;

  for (int e = PORT_A; e <= PORT_B; e++) begin
    if (!outputs[e]) continue;
    if (predicted == 0) begin
      // Held until complete, so dropped when bad or past the kept bytes
      if (!bad_fcs && length <= kept)
        edge_add(e, edge_tagged(frame, length, e, seq, padded), 0, name, source, seq);
    end else if (length > kept && predicted >= kept) begin
      edge_add(e, edge_tagged(frame, kept, e, seq, predicted), 1, {name, ", ended by the queue"},
               source, seq);
    end else if (padded > predicted) begin
      edge_mismatch[e]++;
      edge_add(e, edge_tagged(frame, predicted, e, seq, predicted), 1, {name, ", cut copy"},
               source, seq);
      if (!bad_fcs && length <= kept)
        edge_add(e, edge_tagged(frame, length, e, seq, padded), 0, {name, ", whole copy"}, source,
                 seq);
    end else begin
      if (padded < predicted) edge_mismatch[e]++;
      edge_add(e, edge_tagged(frame, length, e, seq, predicted), bad_fcs || padded < predicted,
               name, source, seq);
    end
  end

  if (outputs[PORT_HOST]) begin
    if (length > kept) edge_add(PORT_HOST, edge_padded(frame, kept), 1, {name, ", host copy"});
    else edge_add(PORT_HOST, edge_padded(frame, length), bad_fcs, {name, ", host copy"});
  end
endfunction

// Outputs of a host frame to a known ring node, or to A, B and the interlink when multicast.
// Host frames are held until complete at every output.
function automatic void edge_expect_host(bytes_t frame, bit bad_fcs, bit multicast, string name);
  int seq;
  int padded;
  padded = frame.size() < 60 ? 60 : frame.size();
  if (!edge_seq.exists(OWN_MAC)) edge_seq[OWN_MAC] = 0;
  seq = edge_seq[OWN_MAC];
  edge_seq[OWN_MAC]++;
  if (bad_fcs) return;
  for (int e = PORT_A; e <= PORT_B; e++)
    edge_add(e, edge_tagged(frame, frame.size(), e, 16'(seq), padded), 0, name, OWN_MAC, seq);
  if (multicast) edge_add(PORT_INTER, edge_padded(frame, frame.size()), 0, {name, ", interlink copy"});
endfunction

// A ring frame from B to unknown unicast, forwarded to A and delivered to the interlink
function automatic void edge_expect_ring(bytes_t frame, bit [3:0] outputs, string name);
  if (outputs[PORT_A]) edge_add(PORT_A, frame, 0, name);
  if (outputs[PORT_INTER]) edge_add(PORT_INTER, edge_untagged(frame), 0, {name, ", interlink copy"});
endfunction

function automatic bit [47:0] mac_at_bytes(bytes_t data, int offset);
  bit [47:0] mac;
  for (int i = 0; i < 6; i++) mac = {mac[39:0], data[offset+i]};
  return mac;
endfunction

function automatic bit edge_round_frame(bytes_t frame);
  return frame.size() >= 20 && mac_at_bytes(frame, 6) == OWN_MAC &&
      {frame[12], frame[13]} == 16'h892F && {frame[18], frame[19]} == 16'h88FB;
endfunction

// Frames of the checked sources, leaving out our own supervision frames
function automatic bit edge_mine(bytes_t frame);
  int at;
  bit [15:0] etype;
  if (frame.size() < 24 || !edge_source.exists(mac_at_bytes(frame, 6))) return 0;
  at = {frame[12], frame[13]} == 16'h8100 ? 16 : 12;
  etype = {frame[at], frame[at+1]};
  if (etype == 16'h892F) etype = {frame[at+6], frame[at+7]};
  return etype != 16'h88FB;
endfunction

// SENDING
// Frames go out one at a time, spaced so that even an output padded to its prediction is over
// before the next frame starts. A failure on a design that pads then stays with that frame.
function automatic longint edge_spacing(int length, int predicted);
  int longest;
  longest = length > predicted ? length : predicted;
  return longint'((length + 24) * 8 / 3 + 2 * (longest + 30) * 8 / 3 + 300);
endfunction

task automatic edge_send_inter(bytes_t frame, bit bad_fcs, bit express, string name);
  bit [3:0] outputs;
  outputs = frame[0][0] ? 4'b1011 : 4'b0011;
  if (edge_next < cycle + 20) edge_next = cycle + 20;
  send(PORT_INTER, frame, bad_fcs, edge_next);
  edge_next += edge_spacing(frame.size(), edge_prediction(frame));
  edge_expect_inter(frame, bad_fcs, express, outputs, name);
endtask

task automatic edge_send_host(bytes_t frame, bit bad_fcs, string name);
  if (edge_next < cycle + 20) edge_next = cycle + 20;
  send(PORT_HOST, frame, bad_fcs, edge_next);
  edge_next += edge_spacing(frame.size(), frame.size()) + longint'(frame.size() * 8 / 3);
  edge_expect_host(frame, bad_fcs, frame[0][0], name);
endtask

// SETUP AND CHECK
// The source is learned with a frame to our own MAC, which goes to the host only
task automatic edge_learn(bit [47:0] source);
  send(PORT_INTER, make_frame(OWN_MAC, source, 60));
  drain();
endtask

task automatic edge_start();
  bytes_t frames[$];
  bit errors[$];
  longint firsts[$];
  int epochs[$];
  drain();
  for (int p = 0; p < 4; p++) begin
    collect(p, frames, errors, firsts, epochs);
    edge_checked[p]  = frames.size();
    edge_mismatch[p] = 0;
    edge_errors[p]   = 0;
    reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * p + `CRS_EV_PRED_MISMATCH)),
             edge_mismatch_base[p]);
    reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * p + `CRS_EV_TX_ERR)), edge_errors_base[p]);
  end
  edge_kept[0] = edge_kept_bytes(1536);
  edge_kept[1] = edge_kept_bytes(1536);
  edge_items.delete();
  edge_seq.delete();
  edge_seq_base.delete();
  edge_rounds_seen = '{0, 0, 0, 0};
  edge_compared = 0;
  edge_next = 0;
endtask

// Leading bytes that an output frame shares with an expected one, sequence number aside
function automatic int edge_common(int index, bytes_t frame);
  int count;
  int at;
  at = edge_items[index].seq_at;
  count = 0;
  while (count < edge_items[index].data.size() && count < frame.size() &&
         (edge_items[index].data[count] == frame[count] || (at >= 0 && (count == at || count == at + 1))))
    count++;
  return count;
endfunction

function automatic bit edge_same(int index, bytes_t frame, bit error);
  return edge_items[index].error == error && edge_items[index].data.size() == frame.size() &&
      edge_common(index, frame) == frame.size();
endfunction

// The first frame of a source sets its base, and every later one must follow from it
function automatic void edge_sequence(int index, bytes_t frame, string step, int port);
  bit [47:0] source;
  bit [15:0] seen;
  bit [15:0] wanted;
  bit [15:0] step_count;
  if (edge_items[index].seq_at < 0) return;
  source = edge_items[index].source;
  seen = {frame[edge_items[index].seq_at], frame[edge_items[index].seq_at+1]};
  step_count = 16'(edge_items[index].seq_index);
  if (source == OWN_MAC) step_count += 16'(edge_rounds_seen[port]);
  if (!edge_seq_base.exists(source)) edge_seq_base[source] = seen - step_count;
  wanted = edge_seq_base[source] + step_count;
  if (seen != wanted)
    fail($sformatf("%s: %s carries sequence %0d, expected %0d", step, edge_items[index].name, seen,
                   wanted));
endfunction

// Every new frame of the checked sources must be one expected at its output, and every expected
// frame must have come. The nearest expected frame, by common leading bytes, names a frame that
// came out wrong.
task automatic edge_check(string step);
  bytes_t frames[$];
  bit errors[$];
  longint firsts[$];
  int epochs[$];
  bit [31:0] value;
  string names[4];
  int found;
  int nearest;
  int compared;
  names = '{"A", "B", "interlink", "host"};
  drain();
  compared = 0;
  for (int p = 0; p < 4; p++) begin
    collect(p, frames, errors, firsts, epochs);
    for (int f = edge_checked[p]; f < frames.size(); f++) begin
      if (edge_round_frame(frames[f])) edge_rounds_seen[p]++;
      if (!edge_mine(frames[f])) continue;
      found = -1;
      nearest = -1;
      foreach (edge_items[i]) begin
        if (edge_items[i].matched || edge_items[i].port != p) continue;
        if (edge_same(i, frames[f], errors[f])) begin
          found = i;
          break;
        end
        if (nearest < 0 || edge_common(i, frames[f]) > edge_common(nearest, frames[f]))
          nearest = i;
      end
      if (found >= 0) begin
        edge_items[found].matched = 1;
        edge_sequence(found, frames[f], step, p);
        compared++;
      end else if (nearest >= 0) begin
        fail($sformatf(
             "%s: output %s sent %0d bytes (tuser %0d) for %s, expected %0d bytes (tuser %0d), first difference at byte %0d",
             step,
             names[p],
             frames[f].size(),
             errors[f],
             edge_items[nearest].name,
             edge_items[nearest].data.size(),
             edge_items[nearest].error,
             edge_common(
                 nearest, frames[f]
             )
             ));
        edge_items[nearest].matched = 1;
      end else fail($sformatf("%s: output %s sent an unexpected frame: %s", step, names[p], show(frames[f])));
    end
    edge_checked[p] = frames.size();
  end
  foreach (edge_items[i]) begin
    if (edge_items[i].matched) continue;
    fail($sformatf("%s: output %s never sent %s (%0d bytes, tuser %0d)", step,
                   names[edge_items[i].port], edge_items[i].name, edge_items[i].data.size(),
                   edge_items[i].error));
    edge_items[i].matched = 1;
  end
  edge_compared += compared;
  $display("%s: %0d frames as expected, %0d compared since the start", step, compared, edge_compared);

  for (int p = 0; p < 4; p++) begin
    reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * p + `CRS_EV_PRED_MISMATCH)), value);
    if (value - edge_mismatch_base[p] != edge_mismatch[p])
      fail($sformatf("%s: PRED_MISMATCH[%0d] rose by %0d, expected %0d", step, p,
                     value - edge_mismatch_base[p], edge_mismatch[p]));
    reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * p + `CRS_EV_TX_ERR)), value);
    if (value - edge_errors_base[p] != edge_errors[p])
      fail($sformatf("%s: TX_ERR[%0d] rose by %0d, expected %0d", step, p,
                     value - edge_errors_base[p], edge_errors[p]));
  end
  $display("%s: PRED_MISMATCH rose by %0d %0d %0d %0d, TX_ERR by %0d %0d %0d %0d", step,
           edge_mismatch[0], edge_mismatch[1], edge_mismatch[2], edge_mismatch[3], edge_errors[0],
           edge_errors[1], edge_errors[2], edge_errors[3]);
endtask

// Every frame from the interlink, or from the interlink with one payload type, is express
task automatic edge_express_rule(int index, int port, bit [3:0] egress, bit police = 0,
                                 bit [15:0] etype = 16'h0000);
  bit [127:0] value;
  bit [127:0] mask;
  value = 0;
  mask  = 0;
  match_ingress(value, mask, port);
  if (etype != 16'h0000) match_etype(value, mask, etype);
  install_rule(index, value, mask, action_of(egress, 1, 0, 0, 0, police));
endtask

task automatic edge_class_maximum(bit express, int maximum);
  class_maximum_set(express, maximum);
  edge_kept[express] = edge_kept_bytes(maximum);
endtask

// EVERY PREDICTED TYPE
// For each type, plain and VLAN-tagged: one byte short, 1,440 bytes short, a frame under 60 bytes
// predicted past 60, frames covered by a prediction of 60, an exact frame, and a short frame
// with a bad FCS. Half the frames are multicast, so the host gets a copy.
task automatic edge_types(bit express);
  bit [15:0] etype;
  bytes_t frame;
  string name;
  int h;
  int length[8];
  int raw[8];
  bit bad[8];
  string what[8];
  for (int vlan = 0; vlan < 2; vlan++) begin
    h = vlan ? 18 : 14;
    for (int t = 0; t < EDGE_TYPES; t++) begin
      etype = edge_type(t);
      if (etype == 16'h0806) begin
        // ARP is always predicted at 60, so only its frames of 60 bytes or less are short
        length = '{24, 42 + vlan * 4, 59, 60, 0, 0, 0, 0};
        what = '{"24 bytes", "unpadded ARP", "59 bytes", "60 bytes", "", "", "", ""};
      end else begin
        length = '{200, 60, 96, 24, 40, 60, 300, 120};
        raw = '{201, 1500, 1536, 100, etype == 16'h86DD ? h + 40 : 50, 60, 300, 400};
        what = '{
            "one byte short",
            "1,440 bytes short",
            "1,440 bytes short of 1,536",
            "24 bytes predicted at 100",
            "40 bytes predicted at 60",
            "60 bytes predicted at 60",
            "exact",
            "short with a bad FCS"
        };
      end
      bad = '{0, 0, 0, 0, 0, 0, 0, 1};
      for (int k = 0; k < 8; k++) begin
        if (length[k] == 0) continue;
        name = $sformatf("%s %s %s%s", edge_type_name(etype), vlan ? "VLAN" : "plain", what[k],
                         express ? " express" : "");
        frame = edge_frame(k % 2 == 1 ? MCAST : EDGE_DA, EDGE_PROXY, length[k], etype, vlan,
                           raw[k]);
        edge_send_inter(frame, bad[k], express, name);
      end
    end
  end
endtask

task automatic test_pred_short_all();
  classifier_checks = 1;
  learn_tables(1, 1);
  edge_learn(EDGE_PROXY);
  edge_start();
  edge_source[EDGE_PROXY] = 1;
  edge_types(0);
  edge_check("normal class");
  edge_express_rule(0, PORT_INTER, 4'hF);
  edge_types(1);
  edge_check("express class");
endtask

// HELD FRAMES
// Host frames, and interlink frames whose length is unknown, wait until complete, so their tag
// describes their own length however their length field reads.
task automatic test_pred_short_held();
  bytes_t frame;
  learn_tables(1, 1);
  edge_learn(EDGE_PROXY);
  edge_start();
  edge_source[EDGE_PROXY] = 1;
  edge_source[OWN_MAC] = 1;
  for (int vlan = 0; vlan < 2; vlan++) begin
    for (int t = 0; t < EDGE_TYPES; t++) begin
      frame = edge_frame(node_mac(1), OWN_MAC, 60 + 17 * t, edge_type(t), vlan, 1500);
      edge_send_host(frame, 0, $sformatf("host %s %0s", edge_type_name(edge_type(t)),
                                         vlan ? "VLAN" : "plain"));
    end
    edge_send_host(edge_frame(node_mac(1), OWN_MAC, 40, 16'h0800, vlan, 300), 0,
                   "host IPv4 40 bytes predicted at 300");
    edge_send_host(edge_frame(node_mac(1), OWN_MAC, 300, 16'h0800, vlan, 200), 0,
                   "host IPv4 300 bytes predicted at 200");
    edge_send_host(edge_frame(MCAST, OWN_MAC, 70, 16'h86DD, vlan, 1000), 0,
                   "host IPv6 multicast 70 bytes predicted at 1,000");
    edge_send_host(edge_frame(node_mac(1), OWN_MAC, 90, 16'h0800, vlan, 1000), 1,
                   "host IPv4 bad FCS");
    edge_send_inter(edge_frame(EDGE_DA, EDGE_PROXY, 100, 16'h0800, vlan, 1600), 0, 0,
                    "interlink IPv4 predicted past 1,536");
    edge_send_inter(edge_frame(EDGE_DA, EDGE_PROXY, 50, 16'h88CC, vlan, 0), 0, 0,
                    "interlink LLDP 50 bytes");
    edge_send_inter(edge_frame(MCAST, EDGE_PROXY, 80, 16'h88CC, vlan, 0), 0, 0,
                    "interlink LLDP multicast");
  end
  edge_check("held frames");
endtask

// CLASS MAXIMUM
// The kept bytes K of the class and the prediction on both sides of each other and of the frame
task automatic edge_maximum_cases(bit express, int maximum);
  int kept;
  int length[12];
  int raw[12];
  bit bad[12];
  string name;
  edge_class_maximum(express, maximum);
  kept = edge_kept[express];
  length = '{40, kept, kept, kept - 1, kept + 1, kept + 1, kept + 20, kept + 40, kept - 10, 50,
             kept - 5, kept + 10};
  raw = '{kept + 40, 1500, kept + 1, kept, 1500, kept + 2, kept, kept - 10, kept - 10, 50, 1500,
          1500};
  bad = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1};
  for (int k = 0; k < 12; k++) begin
    if (raw[k] < 60 && k != 9) continue;
    for (int vlan = 0; vlan < 2; vlan++) begin
      if (vlan && k != 1 && k != 4) continue;
      name = $sformatf("%0d bytes predicted at %0d, %0d kept%s%s%s", length[k],
                       raw[k] < 60 ? 60 : raw[k], kept, vlan ? ", VLAN" : "",
                       bad[k] ? ", bad FCS" : "", express ? ", express" : "");
      edge_send_inter(edge_frame(EDGE_DA, EDGE_PROXY, length[k], 16'h0800, vlan, raw[k]), bad[k],
                      express, name);
    end
  end
  edge_check($sformatf("%s maximum %0d", express ? "express" : "normal", maximum));
endtask

task automatic test_pred_short_maxf();
  classifier_checks = 1;
  learn_tables(1, 1);
  edge_learn(EDGE_PROXY);
  edge_start();
  edge_source[EDGE_PROXY] = 1;
  edge_maximum_cases(0, 60);
  edge_maximum_cases(0, 100);
  edge_class_maximum(0, 1536);
  edge_express_rule(0, PORT_INTER, 4'hF);
  edge_maximum_cases(1, 60);
  edge_maximum_cases(1, 100);
endtask

// BACK TO BACK
// Interlink frames at line rate with ring frames from B among them at A. Once the outputs take
// line rate with a MAC's gap, every frame at A waits behind the one before, so each short frame
// is directly followed by the next.
task automatic edge_burst(bit express, int ready, string step);
  bit [47:0] node;
  bytes_t frame;
  longint start;
  int length[16];
  int raw[16];
  bit bad[16];
  node = node_mac(72);
  set_ready(PORT_A, ready);
  set_ready(PORT_B, ready);
  length = '{60, 200, 100, 40, 50, 120, 80, 300, 24, 61, 1000, 96, 60, 150, 45, 70};
  raw = '{1500, 200, 101, 100, 50, 400, 80, 299, 100, 62, 1200, 1536, 60, 151, 300, 1000};
  bad = '{0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  drain();
  start = cycle + 20;
  for (int k = 0; k < 16; k++) begin
    frame = edge_frame(k % 5 == 3 ? MCAST : EDGE_DA, EDGE_PROXY, length[k],
                       edge_type(k % EDGE_TYPES == 2 ? 0 : k % EDGE_TYPES), k % 3 == 1, raw[k]);
    send(PORT_INTER, frame, bad[k], start);
    edge_expect_inter(frame, bad[k], express, frame[0][0] ? 4'b1011 : 4'b0011,
                      $sformatf("burst frame %0d (%0d bytes predicted at %0d)", k, length[k],
                                edge_prediction(frame)));
  end
  for (int k = 0; k < 6; k++) begin
    frame = ring_frame(PORT_B, EDGE_DA, node, take_seq(node), 60 + 40 * k);
    send(PORT_B, frame, 0, start + 400 + 700 * k);
    edge_expect_ring(frame, 4'b0101, $sformatf("ring frame %0d", k));
  end
  edge_check(step);
endtask

task automatic test_pred_short_burst();
  classifier_checks = 1;
  learn_tables(1, 1);
  edge_learn(EDGE_PROXY);
  edge_start();
  edge_source[EDGE_PROXY] = 1;
  edge_source[node_mac(72)] = 1;

  // Room for the backlog of an express burst behind a MAC's gap
  admission_limits(128, 128, 1536, 1536);
  edge_burst(0, READY_LINE, "normal burst, outputs at line rate");
  edge_burst(0, READY_WIRE, "normal burst, outputs with a gap");
  edge_express_rule(0, PORT_INTER, 4'hF);
  edge_burst(1, READY_LINE, "express burst, outputs at line rate");
  edge_burst(1, READY_WIRE, "express burst, outputs with a gap");
  set_ready(PORT_A, READY_LINE);
  set_ready(PORT_B, READY_LINE);
endtask

// EXPRESS BOUND BESIDE NORMAL TRAFFIC
// Two policed express flows to A: 60-byte interlink IPv4 frames that claim 1,500 bytes, and
// 60-byte PTP frames from B. Beside them, 1,500-byte host frames to A and B and 100-byte ring
// frames from B keep A's normal queue busy. MAXF_EXP is 60, so no express frame can be sent
// again, and no normal interlink frame reaches A. The bound therefore takes one 1,566-byte normal
// frame and M_i of 90 and 84 bytes, with no doubled terms.
task automatic test_pred_short_bound();
  express_flow_t flow;
  bytes_t frame;
  bit [47:0] ring_express;
  bit [47:0] ring_normal;
  bytes_t frames[$];
  bit errors[$];
  longint firsts[$];
  int epochs[$];
  longint start;
  longint t0;
  longint clock;
  int level;
  int pages;
  int longest[2];
  classifier_checks = 1;
  ring_express = node_mac(70);
  ring_normal = node_mac(71);
  learn_tables(1, 1);
  edge_learn(EDGE_PROXY);
  edge_start();
  edge_source[EDGE_PROXY] = 1;
  edge_source[ring_express] = 1;
  u_model.queue_drops_allowed = 1;
  set_ready(PORT_A, READY_WIRE);
  edge_class_maximum(1, 60);

  // Flows and their bounds
  edge_express_rule(0, PORT_INTER, 4'b0001, 1, 16'h0800);
  install_policer(0, EDGE_SIGMA, EDGE_RHO, LINE_RATE);
  edge_express_rule(1, PORT_B, 4'b0001, 1, 16'h88F7);
  install_policer(1, EDGE_SIGMA, EDGE_RHO, LINE_RATE);
  express_flows.delete();
  for (int f = 0; f < 2; f++) begin
    flow.rule = f;
    flow.port = f == 0 ? PORT_INTER : PORT_B;
    flow.inputs = 1;
    flow.sigma = real'(EDGE_SIGMA);
    flow.rho = real'(EDGE_RHO) / 65536.0;
    flow.peak = real'(LINE_RATE) / 65536.0;
    flow.frame_wire = 84;
    flow.name = f == 0 ? "interlink to A" : "ring B to A";
    express_flow_limits(flow, 60, 60, f == 0);
    express_flows.push_back(flow);
  end
  express_bounds();
  pages = express_backlog_pages();
  foreach (express_flows[f])
    $display("express flow %0d (%s): M_i %0.0f, r_i %0.4f, bound D %0.1f cycles", f,
             express_flows[f].name, express_flows[f].work, express_flows[f].input_rate,
             express_flows[f].bound);
  if (pages >= u_model.quota_express - (edge_kept[1] + 4) / 64)
    fail($sformatf("express backlog of %0d pages does not fit the quota", pages));

  // Normal traffic from the start, the interlink burst at t0 and the ring flow from t0 + 2,700
  start = cycle + 20;
  t0 = start + 3000;
  for (int k = 0; k < 4; k++) send(PORT_HOST, make_frame(node_mac(1), OWN_MAC, 1500, 16'h88B8), 0, start);
  clock = start;
  while (clock < t0 + 2700 - 340) begin
    send(PORT_B, ring_frame(PORT_B, EDGE_DA, ring_normal, take_seq(ring_normal), 100, 16'h88B8),
         0, start);
    clock += 331;
  end
  for (int k = 0; k < EDGE_BOUND_RING; k++) begin
    frame = ring_frame(PORT_B, EDGE_DA, ring_express, take_seq(ring_express), 60, 16'h88F7);
    send(PORT_B, frame, 0, t0 + 2700 + 600 * k);
    edge_expect_ring(frame, 4'b0001, $sformatf("ring express frame %0d", k));
    send(PORT_B, ring_frame(PORT_B, EDGE_DA, ring_normal, take_seq(ring_normal), 100, 16'h88B8),
         0, start);
  end

  // The policer passes a frame while its level is above zero and takes 90 bytes for it. The
  // refill over the burst is about 13 bytes, far from changing any outcome.
  level = EDGE_SIGMA;
  for (int k = 0; k < EDGE_BOUND_INTER; k++) begin
    frame = edge_frame(EDGE_DA, EDGE_PROXY, 60, 16'h0800, 0, 1500);
    send(PORT_INTER, frame, 0, t0);
    if (level > 0) begin
      edge_expect_inter(frame, 0, 1, 4'b0001, $sformatf("interlink express frame %0d", k));
      level -= 90;
    end
  end
  edge_check("express bound");

  // Every express frame at A within its M_i
  longest = '{0, 0};
  collect(PORT_A, frames, errors, firsts, epochs);
  foreach (frames[f]) begin
    if (mac_at_bytes(frames[f], 6) == EDGE_PROXY && frames[f].size() > longest[0])
      longest[0] = frames[f].size();
    if (mac_at_bytes(frames[f], 6) == ring_express && frames[f].size() > longest[1])
      longest[1] = frames[f].size();
  end
  for (int f = 0; f < 2; f++) begin
    $display("express flow %0d: longest frame at A %0d bytes, %0d wire bytes against M_i %0.0f",
             f, longest[f], longest[f] + 24, express_flows[f].work);
    if (real'(longest[f] + 24) > express_flows[f].work)
      fail($sformatf("express flow %0d took %0d wire bytes at A, over M_i of %0.0f", f,
                     longest[f] + 24, express_flows[f].work));
  end
  set_ready(PORT_A, READY_LINE);
endtask

// TEST SELECTION
task automatic run_pred_test(string name, output bit found);
  found = 1;
  case (name)
    "pred_short_all": test_pred_short_all();
    "pred_short_held": test_pred_short_held();
    "pred_short_maxf": test_pred_short_maxf();
    "pred_short_burst": test_pred_short_burst();
    "pred_short_bound": test_pred_short_bound();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
