// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// STRICT PRIORITY ON EVERY OUTPUT
// An output chooses its next frame no earlier than the last beat of the frame ahead. An express
// frame is surely queued by then when its queued-by bound has passed, and then the next frame
// must be express. An express frame whose bound lies after that beat, but whose byte 23 (or last
// byte, when held) came before it, may or may not have been queued, so either class may follow.
localparam int PRIORITY_MIN_DECIDED = 8;  // per output

bit priority_all;
int priority_decided[4];
int priority_open_express[4];
int priority_open_normal[4];
int priority_choices[4];

initial priority_all = 0;

function automatic longint express_earliest(int item);
  if (u_model.items[item].held) return u_model.items[item].in_last;
  return u_model.items[item].in_header;
endfunction

function automatic void check_priority_output(int port);
  longint firsts[$];
  longint lasts[$];
  int epochs[$];
  int item_at[longint];
  int express_items[$];
  int surely;
  int maybe;
  int example;
  bit next_express;
  longint choice;
  output_frame_times(port, firsts, lasts, epochs);
  foreach (u_model.items[i]) begin
    if (!u_model.items[i].matched || u_model.items[i].out_port != port) continue;
    if (u_model.items[i].epoch != u_model.resets) continue;
    item_at[u_model.items[i].out_first] = i;
    if (u_model.items[i].express) express_items.push_back(i);
  end

  for (int f = 1; f < firsts.size(); f++) begin
    if (epochs[f-1] != epochs[f] || epochs[f] != u_model.resets) continue;
    choice = lasts[f-1];
    next_express = item_at.exists(firsts[f]) && u_model.items[item_at[firsts[f]]].express;
    priority_choices[port]++;
    surely  = 0;
    maybe   = 0;
    example = -1;
    foreach (express_items[k]) begin
      int e = express_items[k];
      if (u_model.items[e].out_first <= choice) continue;
      if (express_queued(e) <= choice) begin
        surely++;
        if (example < 0) example = e;
      end else if (express_earliest(e) <= choice) maybe++;
    end

    if (surely != 0) begin
      if (next_express) priority_decided[port]++;
      else
        fail($sformatf(
             "output %0d started a normal frame at %0d after the beat at %0d, while %0d express frames were queued (one from input %0d, byte 23 at %0d, queued by %0d, out at %0d)",
             port,
             firsts[f],
             choice,
             surely,
             u_model.items[example].src_port,
             u_model.items[example].in_header,
             express_queued(
                 example
             ),
             u_model.items[example].out_first
             ));
    end else if (maybe != 0) begin
      if (next_express) priority_open_express[port]++;
      else priority_open_normal[port]++;
    end
  end
endfunction

function automatic void check_priority_all();
  for (int port = 0; port < 4; port++) begin
    check_priority_output(port);
    $display(
        "output %0d: %0d choices, %0d with express surely queued, open %0d express and %0d normal",
        port, priority_choices[port], priority_decided[port], priority_open_express[port],
        priority_open_normal[port]);
    if (priority_decided[port] < PRIORITY_MIN_DECIDED)
      fail($sformatf(
           "output %0d met %0d choices with an express frame surely queued, %0d wanted",
           port,
           priority_decided[port],
           PRIORITY_MIN_DECIDED
           ));
  end
endfunction

// Every input sends normal and express frames to three outputs at line rate, so each output is
// offered three times what it can send. Express frames from the interlink are of a predicted
// type (cut through) or not (held toward the ring), and host frames are always held.
localparam int PRIORITY_FRAMES = 120;  // per input

function automatic bytes_t priority_frame(int port, bit express);
  bit [47:0] da;
  bit [47:0] sa;
  bit [15:0] etype;
  int length;
  int roll;
  roll   = $urandom_range(7);
  etype  = express ? ($urandom_range(1) ? 16'h88B8 : 16'h88CC) : 16'h0800;
  length = express ? 60 + $urandom_range(140) : 60 + $urandom_range(440);
  case (port)
    PORT_A, PORT_B: begin
      da = roll < 5 ? MCAST : (roll == 5 ? UNKNOWN_1 : OWN_MAC);
      sa = node_mac(170 + 2 * port + express);
      return ring_frame(port, da, sa, take_seq(sa), length, etype);
    end
    PORT_INTER: begin
      da = roll < 5 ? MCAST : (roll == 5 ? UNKNOWN_1 : OWN_MAC);
      return make_frame(da, proxy_mac(1 + express), length, etype);
    end
    default: begin
      da = roll < 5 ? MCAST : (roll == 5 ? UNKNOWN_1 : node_mac(1));
      return make_frame(da, OWN_MAC, length, etype);
    end
  endcase
endfunction

task automatic test_express_priority_all();
  bit [127:0] value;
  bit [127:0] mask;
  longint start;
  express_room();
  learn_tables(1, 2);
  u_model.queue_drops_allowed = 1;
  priority_all = 1;

  value = 0;
  mask = 0;
  match_etype(value, mask, 16'h88B8);
  install_rule(0, value, mask, action_of(4'hF, 1));
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h88CC);
  install_rule(1, value, mask, action_of(4'hF, 1));

  start = cycle + 20;
  for (int k = 0; k < PRIORITY_FRAMES; k++)
    for (int p = 0; p < 4; p++) send(p, priority_frame(p, $urandom_range(5) == 0), 0, start);
endtask

// TEST SELECTION
task automatic run_bound_test(string name, output bit found);
  found = 1;
  case (name)
    "express_priority_all": test_express_priority_all();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
