// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// CLASSIFIER CHECKS
bit classifier_checks;  // rule counters, policer bands and express bounds checked at the end

initial classifier_checks = 0;

localparam bit [47:0] MCAST_OTHER = 48'h01_00_5E_00_00_11;
localparam int LINE_RATE = 24576;  // 3/8 byte per cycle in 2^-16 byte per cycle
localparam bit [1:0] RESP_SLVERR = 2'b10;

function automatic bit [12:0] action_of(bit [3:0] egress = 4'hF, bit express = 0, bit host_copy = 0,
                                        bit skip_dup = 0, bit drop = 0, bit police = 0);
  bit [12:0] action;
  action = 0;
  action[`CRS_ACT_VALID] = 1'b1;
  action[`CRS_ACT_MASK] = egress;
  action[`CRS_ACT_EXPRESS] = express;
  action[`CRS_ACT_HOST] = host_copy;
  action[`CRS_ACT_SKIP_DUP] = skip_dup;
  action[`CRS_ACT_DROP] = drop;
  action[`CRS_ACT_POLICE] = police;
  return action;
endfunction

// KEY FIELDS
// Each helper sets one field of a rule value and its mask bits
function automatic void match_da(ref bit [127:0] value, ref bit [127:0] mask, input bit [47:0] da);
  value[`CRS_KEY_DA] = da;
  mask[`CRS_KEY_DA]  = '1;
endfunction

function automatic void match_sa(ref bit [127:0] value, ref bit [127:0] mask, input bit [47:0] sa);
  value[`CRS_KEY_SA] = sa[39:0];
  mask[`CRS_KEY_SA]  = '1;
endfunction

function automatic void match_etype(ref bit [127:0] value, ref bit [127:0] mask,
                                    input bit [15:0] etype);
  value[`CRS_KEY_ETYPE] = etype;
  mask[`CRS_KEY_ETYPE]  = '1;
endfunction

function automatic void match_tci(ref bit [127:0] value, ref bit [127:0] mask,
                                  input bit [15:0] tci);
  value[`CRS_KEY_TCI] = tci;
  mask[`CRS_KEY_TCI]  = '1;
endfunction

function automatic void match_ingress(ref bit [127:0] value, ref bit [127:0] mask, input int port);
  value[`CRS_KEY_PORT] = 2'(port);
  mask[`CRS_KEY_PORT]  = '1;
endfunction

function automatic void match_flag(ref bit [127:0] value, ref bit [127:0] mask, input int bit_index,
                                   input bit flag);
  value[bit_index] = flag;
  mask[bit_index]  = 1'b1;
endfunction

// FIRMWARE CALLS AND THE MODEL
task automatic install_rule(int index, bit [127:0] value, bit [127:0] mask, bit [12:0] action);
  rule_write(index, value, mask, action);
  u_model.rule_commit(index, value, mask, action);
endtask

// A refused write answers SLVERR and leaves the policer as it was
task automatic install_policer(int index, int sigma, int rho, int peak);
  police_set(index, 20'(sigma), 20'(rho), 20'(peak));
  if (peak > rho) u_model.police_write(index, sigma, rho, peak);
endtask

task automatic default_action_set(bit [12:0] action);
  reg_write(`CRS_REG_DEFAULT_ACTION, {19'd0, action});
  u_model.default_action = action;
endtask

// POLICER READ BACK
// Loads a policer and compares values and levels with the model. The level is
// known only to within one refill and the debits still on their way.
task automatic check_policer(int index);
  bit [31:0] value;
  longint load_cycle;
  longint level;
  longint band;
  string names[2];
  names = '{"POL_LEVEL_C", "POL_LEVEL_P"};
  reg_write(`CRS_REG_POL_CMD, 32'(index));
  load_cycle = cycle;
  reg_read(`CRS_REG_POL_SIGMA, value);
  if (longint'(value) * 65536 != u_model.pol_sigma[index])
    fail(
        $sformatf(
        "policer %0d POL_SIGMA reads %0d, model %0d", index, value, u_model.pol_sigma[index] / 65536
        ));
  reg_read(`CRS_REG_POL_RHO, value);
  if (longint'(value) != u_model.pol_rho[index])
    fail($sformatf("policer %0d POL_RHO reads %0d, model %0d", index, value, u_model.pol_rho[index]
         ));
  reg_read(`CRS_REG_POL_PEAK, value);
  if (longint'(value) != u_model.pol_peak[index])
    fail($sformatf(
         "policer %0d POL_PEAK reads %0d, model %0d", index, value, u_model.pol_peak[index]));
  for (int bucket = 0; bucket < 2; bucket++) begin
    reg_read(bucket == 0 ? `CRS_REG_POL_LEVEL_C : `CRS_REG_POL_LEVEL_P, value);
    u_model.police_level(index, bucket, load_cycle, level, band);
    $display("policer %0d %s reads %0d, model %0d within %0d", index, names[bucket],
             $signed(value), level, band);
    if (longint'($signed(value)) > level + band || longint'($signed(value)) < level - band)
      fail($sformatf(
           "policer %0d %s reads %0d, model %0d within %0d bytes",
           index,
           names[bucket],
           $signed(
               value
           ),
           level,
           band
           ));
  end
endtask

// The model has no queue admission, so several express frames meeting at one
// output must all fit. A 256-byte class maximum reserves 5 pages instead of 25.
task automatic express_room();
  classifier_checks = 1;
  reg_write(`CRS_REG_MAXF_EXP, 32'd256);
  u_model.maxf_express = 256;
endtask

// RULE COUNTERS AND END CHECKS
task automatic check_rule_counters();
  bit [31:0] value;
  for (int r = 0; r < `CRS_RULES; r++) begin
    reg_read(12'(`CRS_REG_RULE_COUNTERS + 16 * r), value);
    if (value != u_model.rule_frames[r])
      fail($sformatf("RULE_FRAMES[%0d] = %0d, model %0d", r, value, u_model.rule_frames[r]));
    reg_read(12'(`CRS_REG_RULE_COUNTERS + 16 * r + 4), value);
    if (value != u_model.rule_bytes[r])
      fail($sformatf("RULE_BYTES[%0d] = %0d, model %0d", r, value, u_model.rule_bytes[r]));
    reg_read(12'(`CRS_REG_RULE_COUNTERS + 16 * r + 8), value);
    if (value != u_model.rule_policed[r])
      fail($sformatf("RULE_POLICED[%0d] = %0d, model %0d", r, value, u_model.rule_policed[r]));
  end
endtask

task automatic check_classifier();
  check_rule_counters();
  if (u_model.police_ambiguous != 0)
    fail($sformatf(
         "%0d policer checks fell inside the refill band and cannot be called",
         u_model.police_ambiguous
         ));
  if (u_model.rule_race_mixed != 0)
    fail($sformatf(
         "%0d frames met a rule commit whose two rule sets count differently",
         u_model.rule_race_mixed
         ));
  if (express_flows.size() != 0) check_express();
  if (strict_priority) check_strict_priority();
endtask

// KEY FIELD TESTS
// Rule 3 drops what it matches, and every round sends frames that match and
// frames that differ in that field only.
task automatic field_rule(bit [127:0] value, bit [127:0] mask);
  install_rule(3, value, mask, action_of(4'hF, 0, 0, 0, 1));
endtask

// The first TLV is made type 0, so the frame keeps the supervision flag but
// makes no supervision op and leaves the node table and SUP_RX alone
function automatic bytes_t no_sup_op(bytes_t frame);
  frame[24] = 8'd0;
  return frame;
endfunction

task automatic test_cls_fields();
  bit [127:0] value;
  bit [127:0] mask;
  bit [ 47:0] n1;
  bit [ 47:0] n2;
  n1 = node_mac(30);
  n2 = node_mac(31);
  express_room();
  learn_tables(2, 1);

  // DA
  value = 0;
  mask  = 0;
  match_da(value, mask, MCAST);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_A, ring_frame(PORT_A, MCAST_OTHER, n1, take_seq(n1)));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 70));
  send(PORT_INTER, make_frame(MCAST_OTHER, proxy_mac(1), 70));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 64));
  send(PORT_HOST, make_frame(UNKNOWN_1, OWN_MAC, 64));
  drain();

  // SA bits 39 to 0 only, so the top byte does not take part
  value = 0;
  mask  = 0;
  match_sa(value, mask, n1);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_B, ring_frame(PORT_B, MCAST, 48'h06_00_00_00_00_1E, take_seq(48'h06_00_00_00_00_1E)));
  send(PORT_A, ring_frame(PORT_A, MCAST, n2, take_seq(n2)));
  drain();

  // Payload EtherType after the VLAN and HSR tags
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h88B8);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 80, 16'h88B8));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2), 90, 16'h88B8, 1));
  send(PORT_A, make_frame(MCAST, n2, 70, 16'h88B8));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 80, 16'h0800));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 80, 16'h88B8));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 80, 16'h88B8, 0, 0, 0, NET_ID, 1));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 80, 16'h0800));
  drain();

  // 0x892F is an ordinary type on the interlink
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h892F);
  field_rule(value, mask);
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 100, 16'h892F));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 80, 16'h0800));
  drain();

  // VLAN TCI
  value = 0;
  mask  = 0;
  match_tci(value, mask, 16'h6005);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 80, 16'h0800, 1));
  send(PORT_A, make_frame(MCAST, n1, 80, 16'h0800, 1, take_seq(n1), 0, NET_ID, 1, 16'h6006));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2), 80, 16'h0800));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 90, 16'h0800, 0, 0, 0, NET_ID, 1));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 90, 16'h0800, 0, 0, 0, NET_ID, 1, 16'h2005));
  drain();

  // TCI zero matches an untagged frame
  value = 0;
  mask  = 0;
  match_tci(value, mask, 16'h0000);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 80));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2), 80, 16'h0800, 1));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 80, 16'h0800, 0, 0, 0, NET_ID, 1));
  drain();

  // Ingress port
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_INTER);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2)));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 60));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60));
  drain();
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_B);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2)));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60));
  drain();

  // HSR tag flag, set only for ring frames
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_HSR, 1);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_A, make_frame(MCAST, n1, 64));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 100, 16'h892F));
  drain();

  // VLAN tag flag
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_VLAN, 1);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 70, 16'h0800, 1));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 70));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 90, 16'h0800, 0, 0, 0, NET_ID, 1));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 90, 16'h0800, 0, 0, 0, NET_ID, 1));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 90));
  drain();

  // Supervision flag, a tagged ring frame of type 0x88FB
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_SUP, 1);
  field_rule(value, mask);
  send(PORT_A, no_sup_op(make_frame(SUP_DA, n1, 66, 16'h88FB, 1, take_seq(n1), 0)));
  send(PORT_B, no_sup_op(make_frame(SUP_DA, n2, 66, 16'h88FB, 1, take_seq(n2), 1)));
  send(PORT_A, ring_frame(PORT_A, SUP_DA, n1, take_seq(n1), 66, 16'h0800));
  send(PORT_A, make_frame(MCAST, n2, 60, 16'h88FB));
  drain();

  // Multicast flag, which a broadcast also has
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_MCAST, 1);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_A, ring_frame(PORT_A, BCAST, n1, take_seq(n1)));
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, n1, take_seq(n1)));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 60));
  drain();

  // Broadcast flag
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_BCAST, 1);
  field_rule(value, mask);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_B, ring_frame(PORT_B, BCAST, n2, take_seq(n2)));
  send(PORT_INTER, make_frame(BCAST, proxy_mac(1), 60));
  send(PORT_HOST, make_frame(BCAST, OWN_MAC, 60));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60));
  drain();

  // LanId from the path word, whatever the arrival port
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_LANID, 1);
  field_rule(value, mask);
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2)));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1)));
  send(PORT_A, make_frame(MCAST, n1, 60, 16'h0800, 1, take_seq(n1), 1));
  send(PORT_B, make_frame(MCAST, n2, 60));
  drain();

  // Every field at once
  value = 0;
  mask  = 0;
  match_da(value, mask, MCAST);
  match_sa(value, mask, n2);
  match_etype(value, mask, 16'h86DD);
  match_tci(value, mask, 16'h6005);
  match_ingress(value, mask, PORT_B);
  match_flag(value, mask, `CRS_KEY_HSR, 1);
  match_flag(value, mask, `CRS_KEY_VLAN, 1);
  match_flag(value, mask, `CRS_KEY_SUP, 0);
  match_flag(value, mask, `CRS_KEY_MCAST, 1);
  match_flag(value, mask, `CRS_KEY_BCAST, 0);
  match_flag(value, mask, `CRS_KEY_LANID, 1);
  field_rule(value, mask);
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2), 120, 16'h86DD, 1));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2), 120, 16'h0800, 1));
  send(PORT_A, make_frame(MCAST, n2, 120, 16'h86DD, 1, take_seq(n2), 1, NET_ID, 1));
endtask

// PRIORITY AND DEFAULT ACTION
task automatic priority_traffic();
  bit [47:0] n1;
  bit [47:0] n2;
  n1 = node_mac(32);
  n2 = node_mac(33);
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 70));
  send(PORT_B, ring_frame(PORT_B, MCAST, n2, take_seq(n2), 72));
  send(PORT_A, ring_frame(PORT_A, BCAST, n1, take_seq(n1), 74));
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, n1, take_seq(n1), 76));
  send(PORT_B, ring_frame(PORT_B, OWN_MAC, n2, take_seq(n2), 78));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 80));
  send(PORT_INTER, make_frame(BCAST, proxy_mac(1), 82));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 84));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 86));
  send(PORT_HOST, make_frame(UNKNOWN_1, OWN_MAC, 88));
  drain();
endtask

task automatic test_cls_priority();
  bit [127:0] value;
  bit [127:0] mask;
  bit [ 12:0] never;
  express_room();
  learn_tables(1, 1);

  // An invalid rule that would match everything
  never = action_of(4'hF, 0, 0, 0, 1);
  never[`CRS_ACT_VALID] = 1'b0;
  install_rule(1, 0, 0, never);

  value = 0;
  mask  = 0;
  match_da(value, mask, MCAST);
  match_ingress(value, mask, PORT_A);
  install_rule(2, value, mask, action_of(4'hF, 0, 0, 0, 1));

  value = 0;
  mask  = 0;
  match_da(value, mask, MCAST);
  install_rule(7, value, mask, action_of(4'b1000, 1));

  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_MCAST, 1);
  install_rule(20, value, mask, action_of(4'b0100));

  // All-zero mask matches every frame
  install_rule(31, 0, 0, action_of(4'b1111, 0, 1));
  priority_traffic();

  // Without rule 31 the rest take the default action
  install_rule(31, 0, 0, never);
  default_action_set(13'h0B0);
  priority_traffic();

  // Rule 2 made invalid, so rule 7 takes its frames
  value = 0;
  mask  = 0;
  match_da(value, mask, MCAST);
  match_ingress(value, mask, PORT_A);
  never = action_of(4'hF, 0, 0, 0, 1);
  never[`CRS_ACT_VALID] = 1'b0;
  install_rule(2, value, mask, never);
  default_action_set(13'h0F0);
  priority_traffic();

  // The same match at a lower index wins
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_BCAST, 1);
  install_rule(0, value, mask, action_of(4'b0011));
  priority_traffic();
endtask

// EACH ACTION AT THE TOP
task automatic test_cls_actions();
  bit     [127:0] value;
  bit     [127:0] mask;
  bit     [ 47:0] skipper;
  bit     [ 47:0] policed;
  bit     [ 47:0] n1;
  bytes_t         frame;
  skipper = node_mac(40);
  policed = node_mac(41);
  n1 = node_mac(42);
  express_room();
  learn_tables(2, 2);

  // Egress mask per input
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_A);
  match_flag(value, mask, `CRS_KEY_MCAST, 1);
  install_rule(4, value, mask, action_of(4'b1100));
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_INTER);
  match_da(value, mask, UNKNOWN_2);
  install_rule(5, value, mask, action_of(4'b0001));
  value = 0;
  mask  = 0;
  match_ingress(value, mask, PORT_HOST);
  match_da(value, mask, MCAST);
  install_rule(6, value, mask, action_of(4'b0110));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 80));
  send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, n1, take_seq(n1), 80));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 90));
  send(PORT_INTER, make_frame(UNKNOWN_2, proxy_mac(1), 40));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 100));
  drain();

  // Host copy, which never brings back a removed frame
  value = 0;
  mask  = 0;
  match_da(value, mask, UNKNOWN_1);
  install_rule(8, value, mask, action_of(4'hF, 0, 1));
  value = 0;
  mask  = 0;
  match_da(value, mask, proxy_mac(2));
  install_rule(9, value, mask, action_of(4'hF, 0, 1));
  value = 0;
  mask  = 0;
  match_sa(value, mask, OWN_MAC);
  install_rule(10, value, mask, action_of(4'hF, 0, 1));
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, n1, take_seq(n1), 90));
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, n1, take_seq(n1), 90, 16'h0800, 1));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 96));
  send(PORT_INTER, make_frame(UNKNOWN_1, proxy_mac(1), 96, 16'h0800, 0, 0, 0, NET_ID, 1));
  send(PORT_INTER, make_frame(proxy_mac(2), proxy_mac(1), 70));
  send(PORT_A, ring_frame(PORT_A, MCAST, OWN_MAC, 16'd9, 70));
  send(PORT_HOST, make_frame(UNKNOWN_1, OWN_MAC, 70));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 66));
  drain();

  // Skip duplicate discard: both copies pass, and neither is recorded
  value = 0;
  mask  = 0;
  match_sa(value, mask, skipper);
  install_rule(11, value, mask, action_of(4'hF, 0, 0, 1));
  send_pair(PORT_A, ring_frame(PORT_A, MCAST, skipper, 16'd200, 80), 600);
  drain();
  send_pair(PORT_B, ring_frame(PORT_B, UNKNOWN_1, skipper, 16'd201, 90), 100);
  drain();
  install_rule(11, value, mask, action_of(4'hF));
  send_pair(PORT_A, ring_frame(PORT_A, MCAST, skipper, 16'd200, 80), 600);
  drain();

  // Drop after a rule count, on every input
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h88CC);
  install_rule(12, value, mask, action_of(4'hF, 0, 1, 0, 1));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 90, 16'h88CC));
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, n1, take_seq(n1), 90, 16'h88CC));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 90, 16'h88CC));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 90, 16'h88CC));
  drain();

  // Express class
  value = 0;
  mask  = 0;
  match_etype(value, mask, 16'h88BA);
  install_rule(13, value, mask, action_of(4'hF, 1));
  send(PORT_A, ring_frame(PORT_A, MCAST, n1, take_seq(n1), 100, 16'h88BA));
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 100, 16'h88BA));
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 100, 16'h88BA));
  drain();

  // Police: the committed bucket passes three frames of 124 wire bytes and
  // refills 0.01 byte per cycle
  value = 0;
  mask  = 0;
  match_sa(value, mask, policed);
  install_rule(14, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(14, 300, 655, LINE_RATE);
  for (int k = 0; k < 6; k++)
    send(PORT_A, ring_frame(PORT_A, MCAST, policed, take_seq(policed), 100), 0, cycle + 20);
  drain();
  check_policer(14);
  wait_cycles(30000);
  send(PORT_B, ring_frame(PORT_B, MCAST, policed, take_seq(policed), 100));
  drain();
  check_policer(14);
endtask

// RANDOM RULES AND TRAFFIC
// Rules are drawn over the same small pools of field values as the frames, so
// overlaps and priority come up often. Frames are spaced so that no queue fills.
task automatic test_cls_random();
  bit [127:0] value;
  bit [127:0] mask;
  bit [12:0] action;
  bit [47:0] das[5];
  bit [47:0] ring_sources[3];
  bit [15:0] types[4];
  bit [47:0] da;
  bit [47:0] sa;
  longint next[4];
  int port;
  express_room();
  learn_tables(2, 2);
  das = '{MCAST, BCAST, UNKNOWN_1, node_mac(1), OWN_MAC};
  ring_sources = '{node_mac(50), node_mac(51), node_mac(52)};
  types = '{16'h0800, 16'h88B8, 16'h86DD, 16'h88CC};

  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 8; k++) begin
      value = 0;
      mask  = 0;
      if ($urandom_range(2) == 0) match_da(value, mask, das[$urandom_range(4)]);
      if ($urandom_range(3) == 0) match_sa(value, mask, ring_sources[$urandom_range(2)]);
      if ($urandom_range(2) == 0) match_etype(value, mask, types[$urandom_range(3)]);
      if ($urandom_range(4) == 0) match_tci(value, mask, $urandom_range(1) ? 16'h6005 : 16'h0);
      if ($urandom_range(2) == 0) match_ingress(value, mask, $urandom_range(3));
      for (int f = 0; f < 6; f++)
      if ($urandom_range(5) == 0) match_flag(value, mask, f, $urandom_range(1));
      action = action_of(
          4'($urandom_range(
              1, 15
          )),
          $urandom_range(
              3
          ) == 0,
          $urandom_range(
              4
          ) == 0,
          $urandom_range(
              4
          ) == 0,
          $urandom_range(
              6) == 0
      );
      if ($urandom_range(7) == 0) action[`CRS_ACT_VALID] = 1'b0;
      install_rule($urandom_range(31), value, mask, action);
    end
    if (round == 2) default_action_set(13'(16 * $urandom_range(1, 15)));

    for (int p = 0; p < 4; p++) next[p] = cycle + 10 + $urandom_range(300);
    for (int k = 0; k < 60; k++) begin
      port = $urandom_range(3);
      da   = das[$urandom_range(4)];
      case (port)
        PORT_A, PORT_B: begin
          sa = ring_sources[$urandom_range(2)];
          if ($urandom_range(5) == 0)
            send(port, make_frame(
                 da,
                 sa,
                 60 + $urandom_range(
                     100
                 ),
                 types[$urandom_range(
                     3
                 )],
                 0,
                 0,
                 0,
                 NET_ID,
                 $urandom_range(
                     1)
                 ), 0, next[port]);
          else
            send(port, ring_frame(
                 port,
                 da,
                 sa,
                 take_seq(
                     sa
                 ),
                 60 + $urandom_range(
                     100
                 ),
                 types[$urandom_range(
                     3
                 )],
                 $urandom_range(
                     3) == 0
                 ), 0, next[port]);
        end
        PORT_INTER:
        send(port, make_frame(
             da == OWN_MAC && $urandom_range(
                 1
             ) ? proxy_mac(
                 2
             ) : da,
             proxy_mac(
                 1
             ),
             60 + $urandom_range(
                 100
             ),
             types[$urandom_range(
                 3
             )],
             0,
             0,
             0,
             NET_ID,
             $urandom_range(
                 3) == 0
             ), 0, next[port]);
        default:
        send(port, make_frame(
             da,
             OWN_MAC,
             60 + $urandom_range(
                 100
             ),
             types[$urandom_range(
                 3
             )],
             0,
             0,
             0,
             NET_ID,
             $urandom_range(
                 3) == 0
             ), 0, next[port]);
      endcase
      next[port] += 700 + $urandom_range(900);
    end
    drain();
  end
endtask

// RULE COMMIT UNDER TRAFFIC
// Headers from the margin before the commit to its response may see either rule
task automatic rule_write_racing(int index, bit [127:0] value, bit [127:0] mask, bit [12:0] action,
                                 int margin = 32);
  for (int k = 0; k < 4; k++) reg_write(12'(`CRS_REG_RULE_VALUE + 4 * k), value[32*k+:32]);
  for (int k = 0; k < 4; k++) reg_write(12'(`CRS_REG_RULE_MASK + 4 * k), mask[32*k+:32]);
  reg_write(`CRS_REG_RULE_ACTION, {19'd0, action});
  u_model.alt_rules = u_model.rules;
  u_model.alt_default_action = u_model.default_action;
  u_model.rule_commit(index, value, mask, action);
  u_model.rule_window = 1;
  wait_cycles(margin);
  reg_write(`CRS_REG_RULE_CMD, 32'(index) | (32'd1 << `CRS_RULE_CMD_COMMIT));
  u_model.rule_window = 0;
endtask

function automatic void commit_traffic(longint start);
  bit [47:0] a;
  bit [47:0] b;
  a = node_mac(44);
  b = node_mac(45);
  send(PORT_A, ring_frame(PORT_A, MCAST, a, take_seq(a), 60 + $urandom_range(40)), 0, start);
  send(PORT_B, ring_frame(PORT_B, UNKNOWN_1, b, take_seq(b), 60 + $urandom_range(40)), 0,
       start + 3);
  send(PORT_INTER, make_frame(MCAST, proxy_mac(1), 60 + $urandom_range(40)), 0, start + 6);
  send(PORT_HOST, make_frame(MCAST, OWN_MAC, 60 + $urandom_range(40)), 0, start + 9);
endfunction

task automatic test_cls_commit_traffic();
  bit [127:0] value;
  bit [127:0] mask;
  bit [3:0] masks[4];
  longint start;
  longint write_at;
  express_room();
  learn_tables(1, 1);

  // Every rule keeps at least one output, so both rule sets count alike
  masks = '{4'b1111, 4'b1010, 4'b0110, 4'b1001};
  value = 0;
  mask  = 0;
  match_flag(value, mask, `CRS_KEY_MCAST, 1);
  install_rule(6, value, mask, action_of(masks[0]));
  for (int round = 1; round < 17; round++) begin
    start = cycle + 20;
    commit_traffic(start);
    commit_traffic(start + 1000);
    write_at = start - 11 + $urandom_range(60);
    while (cycle < write_at) @(posedge clk);
    rule_write_racing(6, value, mask, action_of(masks[round%4], round % 3 == 0));
    while (cycle < start + 2200) @(posedge clk);
  end
  drain();
  if (u_model.eithers.size() == 0) fail("no frame met a rule commit");
endtask

// REGISTERS OF THE CLASSIFIER AND POLICERS
task automatic test_cls_registers();
  bit [127:0] value;
  bit [127:0] mask;
  bit [ 12:0] action;
  bit [ 31:0] word;
  classifier_checks = 1;

  reg_read(`CRS_REG_DEFAULT_ACTION, word);
  if (word[12:1] != 12'h078) fail($sformatf("DEFAULT_ACTION resets to 0x%0h", word));

  // Commit, scribble over the staging registers, then load back
  value  = {32'h0123_4567, 32'h89AB_CDEF, 32'h0F1E_2D3C, 32'h4B5A_6978};
  mask   = {32'hFFFF_0000, 32'h00FF_FF00, 32'h0000_FFFF, 32'hF0F0_F0F0};
  action = action_of(4'b1010, 1, 1, 0, 0, 1);
  install_rule(17, value, mask, action);
  reg_read(`CRS_REG_RULE_CMD, word);
  if (word != 32'h0000_0111) fail($sformatf("RULE_CMD reads 0x%08h after a commit of 17", word));
  for (int k = 0; k < 4; k++) reg_write(12'(`CRS_REG_RULE_VALUE + 4 * k), 32'hDEAD_BEEF);
  for (int k = 0; k < 4; k++) reg_write(12'(`CRS_REG_RULE_MASK + 4 * k), 32'h5555_AAAA);
  reg_write(`CRS_REG_RULE_ACTION, 32'hFFFF_FFFF);
  reg_read(`CRS_REG_RULE_ACTION, word);
  if (word != 32'h0000_1FF1) fail($sformatf("RULE_ACTION reads 0x%08h after all ones", word));
  reg_write(`CRS_REG_RULE_CMD, 32'd17);
  reg_read(`CRS_REG_RULE_CMD, word);
  if (word != 32'h0000_0011) fail($sformatf("RULE_CMD reads 0x%08h after a load of 17", word));
  for (int k = 0; k < 4; k++) begin
    reg_read(12'(`CRS_REG_RULE_VALUE + 4 * k), word);
    if (word != value[32*k+:32])
      fail($sformatf(
           "rule 17 RULE_VALUE[%0d] loads 0x%08h, 0x%08h committed", k, word, value[32*k+:32]));
    reg_read(12'(`CRS_REG_RULE_MASK + 4 * k), word);
    if (word != mask[32*k+:32])
      fail($sformatf(
           "rule 17 RULE_MASK[%0d] loads 0x%08h, 0x%08h committed", k, word, mask[32*k+:32]));
  end
  reg_read(`CRS_REG_RULE_ACTION, word);
  if (word != {19'd0, action})
    fail($sformatf("rule 17 RULE_ACTION loads 0x%08h, 0x%08h committed", word, action));

  // A rule never written loads as zero
  reg_write(`CRS_REG_RULE_CMD, 32'd30);
  for (int k = 0; k < 4; k++) begin
    reg_read(12'(`CRS_REG_RULE_VALUE + 4 * k), word);
    if (word != 0) fail($sformatf("rule 30 RULE_VALUE[%0d] loads 0x%08h", k, word));
  end
  reg_read(`CRS_REG_RULE_ACTION, word);
  if (word != 0) fail($sformatf("rule 30 RULE_ACTION loads 0x%08h", word));

  // Rule 17 is taken out again before traffic
  install_rule(17, 0, 0, 13'h0);

  // Policer values, full buckets and refused writes
  reg_write(`CRS_REG_POL_SIGMA, 32'hFFFF_FFFF);
  reg_read(`CRS_REG_POL_SIGMA, word);
  if (word != 32'h000F_FFFF) fail($sformatf("POL_SIGMA reads 0x%08h after all ones", word));
  install_policer(3, 1000, 3000, 20000);
  check_policer(3);
  install_policer(3, 10, 5000, 5000);
  install_policer(3, 10, 5000, 4000);
  check_policer(3);
  install_policer(4, 500, 100, 100);
  check_policer(4);
  install_policer(5, 1048575, 24575, LINE_RATE);
  check_policer(5);

  // Counters are read only
  reg_write(`CRS_REG_RULE_COUNTERS, 32'h1, RESP_SLVERR);
  reg_write(`CRS_REG_POL_LEVEL_C, 32'h1, RESP_SLVERR);
  learn_tables(1, 1);
endtask

// POLICER CONFORMANCE
// Frames of one flow come every period cycles. A period of 2,001 cycles walks
// the header and end ops across every phase of the 32-cycle refill, so some op
// meets a refill on the same policer. With the refill over one period about
// half a frame, levels alternate about 60 bytes apart around zero and stay
// clear of the refill band.
task automatic policer_flow(int port, bit [47:0] source, int frames, int length, longint period,
                            int check_every, int policer);
  longint start;
  start = cycle + 20;
  for (int k = 0; k < frames; k++)
    send(port, ring_frame(port, MCAST, source, take_seq(source), length), 0, start + period * k);
  for (int k = 0; k < frames; k++) begin
    if (k % check_every != check_every - 1) continue;
    while (cycle < start + period * k + period / 2) @(posedge clk);
    check_policer(policer);
  end
  drain();
  check_policer(policer);
endtask

task automatic test_cls_policer();
  bit [127:0] value;
  bit [127:0] mask;
  bit [ 47:0] flow;
  bit [ 47:0] peak_flow;
  bit [ 47:0] twins;
  bit [ 47:0] merge_flow;
  merge_flow = node_mac(63);
  flow = node_mac(60);
  peak_flow = node_mac(61);
  twins = node_mac(62);
  classifier_checks = 1;
  learn_tables(1, 1);

  // Committed bucket
  value = 0;
  mask  = 0;
  match_sa(value, mask, flow);
  install_rule(9, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(9, 400, 2031, LINE_RATE);
  policer_flow(PORT_A, flow, 64, 100, 2001, 8, 9);

  // Peak bucket, with a committed depth that never runs out
  value = 0;
  mask  = 0;
  match_sa(value, mask, peak_flow);
  install_rule(10, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(10, 1000000, 1000, 10486);
  policer_flow(PORT_B, peak_flow, 48, 200, 701, 8, 10);

  // Twins discarded as duplicates are checked but never debited
  value = 0;
  mask  = 0;
  match_sa(value, mask, twins);
  install_rule(11, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(11, 2000, 655, LINE_RATE);
  for (int k = 0; k < 6; k++) begin
    send_pair(k % 2, ring_frame(k % 2, MCAST, twins, 16'(300 + k), 120), 700);
    drain();
  end
  check_policer(11);

  // Refills meeting debits. At 0.3 byte per cycle a refill is worth 9.6 bytes and
  // the bucket never reaches its depth, so refills lost to merges add up past
  // the read back band over 150 debits on every phase.
  value = 0;
  mask  = 0;
  match_sa(value, mask, merge_flow);
  install_rule(12, value, mask, action_of(4'hF, 0, 0, 0, 0, 1));
  install_policer(12, 200000, 19661, LINE_RATE);
  for (int k = 0; k < 150; k++)
    send(PORT_A, ring_frame(PORT_A, MCAST, merge_flow, take_seq(merge_flow), 100), 0, cycle + 20);
  drain();
  check_policer(12);

  // A new write refills the buckets, and a passed frame debits the new ones
  install_policer(9, 5000, 2031, LINE_RATE);
  check_policer(9);
  policer_flow(PORT_A, flow, 8, 100, 2001, 4, 9);
endtask

// EXPRESS LATENCY
// Three policed express flows, from A, B and the interlink, all to the host
// output, burst together while normal traffic fills every output.
typedef struct {
  int    rule;
  int    port;
  real   sigma;
  real   sigma_eff;  // committed burst of the policer's own arrival curve
  real   rho;
  real   peak;
  real   burst;  // s_i
  real   work;  // M_i
  real   input_rate;  // r_i
  real   bound;
  real   service;  // g_i
  int    inputs;  // n_i
  int    frame_wire;
  string name;
} express_flow_t;

express_flow_t express_flows[$];
int express_quota;
int express_maxf;

// M_i and r_i of a flow whose shortest frame is shortest bytes, at the present MAXF_EXP
function automatic void express_flow_limits(ref express_flow_t flow, input int maxf, int shortest,
                                            bit gains_tag);
  int pages;
  int kept;
  pages = (4 + (maxf + 3) / 4 * 4 + 63) / 64;
  kept = 64 * pages - 4 < 1536 ? 64 * pages - 4 : 1536;
  flow.work = real'(kept + 24 + (gains_tag ? 6 : 0));
  flow.input_rate = 0.375 * real'((shortest < 60 ? 60 : shortest) + 24 + (gains_tag ? 6 : 0)) /
      real'(shortest + 24);
endfunction

// Work of flow i in t cycles, the lowest of its three lines
function automatic real express_curve(real at[3], real slope[3], real t);
  real lowest;
  lowest = at[0] + slope[0] * t;
  for (int k = 1; k < 3; k++) if (at[k] + slope[k] * t < lowest) lowest = at[k] + slope[k] * t;
  return lowest;
endfunction

// The three lines of flow i's arrival curve at its output
function automatic void express_lines(int i, output real at[3], output real slope[3]);
  at[0] = express_flows[i].burst;
  slope[0] = express_flows[i].rho;
  at[1] = 1566.0 + 32.0 * express_flows[i].peak + express_flows[i].inputs * express_flows[i].work;
  slope[1] = express_flows[i].peak;
  at[2] = express_flows[i].inputs * express_flows[i].work;
  slope[2] = express_flows[i].inputs * express_flows[i].input_rate;
endfunction

// D_i of the Express latency bound, rates in wire bytes per cycle. These flows are cut through
// and take no host frames, so J_i is 0 and the input line applies.
function automatic void express_bounds();
  real line;
  real g;
  real others;
  real at[3];
  real slope[3];
  real h;
  real t;
  line = 0.375;
  foreach (express_flows[i]) begin
    express_flows[i].burst = express_flows[i].sigma + 32.0 * express_flows[i].rho +
        express_flows[i].inputs * express_flows[i].work;
    express_flows[i].sigma_eff = express_flows[i].sigma + 32.0 * express_flows[i].rho +
        1566.0 * express_flows[i].inputs;
  end
  foreach (express_flows[i]) begin
    g = line;
    others = 0;
    foreach (express_flows[j]) begin
      if (j == i) continue;
      g -= express_flows[j].rho;
      others += express_flows[j].burst;
    end
    express_lines(i, at, slope);

    // Largest horizontal distance, at t = 0 or where two lines meet
    h = express_curve(at, slope, 0.0) / g;
    for (int k = 0; k < 3; k++)
    for (int l = k + 1; l < 3; l++) begin
      if (slope[k] == slope[l]) continue;
      t = (at[l] - at[k]) / (slope[k] - slope[l]);
      if (t >= 0.0 && express_curve(at, slope, t) / g - t > h)
        h = express_curve(at, slope, t) / g - t;
    end
    express_flows[i].bound   = 96.0 + (1566.0 + others) / g + 3.0 + 3.0 + h;
    express_flows[i].service = g;
  end
endfunction

// A policer write fills both buckets, so no arrival curve spans one
function automatic bit policer_written_between(int r, longint first, longint last);
  foreach (u_model.pol_written[r][k])
  if (u_model.pol_written[r][k] > first && u_model.pol_written[r][k] <= last) return 1;
  return 0;
endfunction

// The wire bytes of a flow's frames at each output, counted at their byte 23, stay under the
// arrival curve of the Express latency bound
function automatic void express_output_curve(int f);
  real at[3];
  real slope[3];
  real span;
  real work;
  int chosen[$];
  express_lines(f, at, slope);
  for (int out_port = 0; out_port < 4; out_port++) begin
    chosen.delete();
    foreach (u_model.items[i])
    if (u_model.items[i].matched && u_model.items[i].express &&
        u_model.items[i].rule == express_flows[f].rule && u_model.items[i].out_port == out_port)
      chosen.push_back(i);
    chosen.sort() with (u_model.items[item].in_header);
    foreach (chosen[a]) begin
      work = 0;
      for (int b = a; b < chosen.size(); b++) begin
        if (policer_written_between(
                express_flows[f].rule,
                u_model.items[chosen[a]].in_header,
                u_model.items[chosen[b]].in_header
            ))
          break;
        work += real'((u_model.items[chosen[b]].data.size() < 60 ? 60 :
                       u_model.items[chosen[b]].data.size()) + 24);
        span = real'(u_model.items[chosen[b]].in_header - u_model.items[chosen[a]].in_header);
        if (work > express_curve(at, slope, span))
          fail($sformatf(
               "express flow %0d brought %0.0f wire bytes to output %0d in %0.0f cycles, curve %0.1f",
               f,
               work,
               out_port,
               span,
               express_curve(
                   at, slope, span
               )
               ));
      end
    end
  end
endfunction

// The bound holds only while the backlog fits the express quota
function automatic int express_backlog_pages();
  int  pages;
  int  frame_pages;
  real backlog;
  pages = 0;
  foreach (express_flows[i]) begin
    backlog = express_flows[i].burst + express_flows[i].rho * express_flows[i].bound;
    frame_pages = (4 + (express_flows[i].frame_wire - 24 + 3) / 4 * 4 + 63) / 64;
    pages += int'($ceil(backlog / express_flows[i].frame_wire)) * frame_pages;
  end
  return pages;
endfunction

task automatic check_express();
  longint worst[int];
  int count[int];
  int latency;
  longint window_bytes;
  real curve;
  real span;
  foreach (u_model.items[i]) begin
    if (!u_model.items[i].express || u_model.items[i].rule < 0) continue;
    if (!u_model.items[i].matched) continue;
    latency = int'(u_model.items[i].out_first - u_model.items[i].in_first);
    if (!worst.exists(u_model.items[i].rule) || latency > worst[u_model.items[i].rule])
      worst[u_model.items[i].rule] = latency;
    count[u_model.items[i].rule] = count.exists(u_model.items[i].rule) ?
        count[u_model.items[i].rule] + 1 : 1;
  end
  foreach (express_flows[f]) begin
    int r;
    r = express_flows[f].rule;
    if (!worst.exists(r)) begin
      fail($sformatf("express flow %0d (%s) delivered nothing", f, express_flows[f].name));
      continue;
    end
    $display("express flow %0d: measured max %0d cycles, bound %0d cycles", f, worst[r],
             longint'($floor(express_flows[f].bound)));
    $display("  %s, rule %0d, %0d frames, sigma_eff %0.1f, rho %0.4f, C %0.4f",
             express_flows[f].name, r, count[r], express_flows[f].sigma_eff, express_flows[f].rho,
             express_flows[f].peak);
    if (real'(worst[r]) > express_flows[f].bound)
      fail($sformatf(
           "express flow %0d (%s): measured max %0d cycles over its bound D of %0.1f",
           f,
           express_flows[f].name,
           worst[r],
           express_flows[f].bound
           ));

    // Frames the policer passed stay under the arrival curve the bound uses
    for (int i = 0; i < u_model.passed_cycle[r].size(); i++) begin
      window_bytes = 0;
      for (int j = i; j < u_model.passed_cycle[r].size(); j++) begin
        if (policer_written_between(r, u_model.passed_cycle[r][i], u_model.passed_cycle[r][j]))
          break;
        window_bytes += u_model.passed_wire[r][j];
        span  = real'(u_model.passed_cycle[r][j] - u_model.passed_cycle[r][i]);
        curve = express_flows[f].sigma_eff + express_flows[f].rho * span;
        if (1566.0 + express_flows[f].peak * (span + 32.0) + 1566.0 * express_flows[f].inputs <
            curve)
          curve = 1566.0 + express_flows[f].peak * (span + 32.0) + 1566.0 * express_flows[f].inputs;
        if (real'(window_bytes) > curve)
          fail($sformatf(
               "express flow %0d passed %0d bytes in %0d cycles, curve %0.1f",
               f,
               window_bytes,
               u_model.passed_cycle[r][j] - u_model.passed_cycle[r][i],
               curve
               ));
      end
    end
    express_output_curve(f);
  end
endtask

task automatic test_express_latency(int express_length);
  bit [127:0] value;
  bit [127:0] mask;
  bit [47:0] sources[3];
  bit [47:0] normal_sources[3];
  int ports[3];
  int sigma;
  int rho;
  int burst;
  int rounds;
  longint gap;
  longint start;
  real clock[4];
  real burst_at;
  int pages;
  int length;
  bytes_t frame;
  express_flow_t flow;
  classifier_checks = 1;
  learn_tables(1, 1);
  u_model.queue_drops_allowed = 1;

  ports = '{PORT_A, PORT_B, PORT_INTER};
  sources = '{node_mac(90), node_mac(91), proxy_mac(5)};
  normal_sources = '{node_mac(92), node_mac(93), proxy_mac(6)};
  sigma = 500;
  rho = 1311;  // 0.02 byte per cycle
  burst = express_length <= 60 ? 5 : 3;
  rounds = 3;
  gap = 34000;

  // Class limits sized for the flow set
  express_maxf = 256;
  reg_write(`CRS_REG_MAXF_EXP, 32'(express_maxf));
  u_model.maxf_express = express_maxf;
  express_quota = 160;
  reg_write(`CRS_REG_QUOTA_EXP, 32'(express_quota));
  reg_write(`CRS_REG_QUOTA_NORM, 32'(256 - express_quota));

  // One policed express rule per input, all to the host output only
  express_flows.delete();
  foreach (ports[f]) begin
    value = 0;
    mask  = 0;
    match_ingress(value, mask, ports[f]);
    match_etype(value, mask, 16'h88B8);
    install_rule(f, value, mask, action_of(4'b1000, 1, 0, 0, 0, 1));
    install_policer(f, sigma, rho, LINE_RATE);
    flow.rule = f;
    flow.port = ports[f];
    flow.inputs = 1;
    flow.sigma = real'(sigma);
    flow.rho = real'(rho) / 65536.0;
    flow.peak = real'(LINE_RATE) / 65536.0;
    flow.frame_wire = (express_length < 60 ? 60 : express_length) + 24;
    flow.name = f == 0 ? "ring A" : f == 1 ? "ring B" : "interlink";
    express_flow_limits(flow, express_maxf, express_length, 0);
    express_flows.push_back(flow);
  end
  express_bounds();
  pages = express_backlog_pages();
  foreach (express_flows[f])
    if (express_flows[f].service <= express_flows[f].rho)
      fail($sformatf("express flow %0d has g_i at or below its rho", f));
  $display("express backlog %0d pages, quota %0d less %0d reserved", pages, express_quota,
           (4 + express_maxf + 63) / 64);
  if (pages >= express_quota - (4 + express_maxf + 63) / 64)
    fail("the express flow set does not fit the express quota");

  // Every input at line rate, with express bursts at the same times
  start = cycle + 20;
  foreach (clock[p]) clock[p] = real'(start);
  for (int round = 0; round < rounds; round++) begin
    burst_at = real'(start) + 2000.0 + real'(gap) * round;
    for (int p = 0; p < 4; p++) begin
      while (clock[p] < burst_at) begin
        length = 60 + $urandom_range(240);
        case (p)
          PORT_A:
          frame = ring_frame(PORT_A, MCAST, normal_sources[0], take_seq(normal_sources[0]), length);
          PORT_B:
          frame = ring_frame(PORT_B, MCAST, normal_sources[1], take_seq(normal_sources[1]), length);
          PORT_INTER: frame = make_frame(MCAST, normal_sources[2], length);
          default: frame = make_frame(MCAST, OWN_MAC, length);
        endcase
        send(p, frame, 0, start);
        clock[p] += real'(length + 24) * 8.0 / 3.0;
      end
      if (p == PORT_HOST) continue;
      for (int k = 0; k < burst; k++) begin
        if (p == PORT_INTER) frame = make_frame(OWN_MAC, sources[2], express_length, 16'h88B8);
        else
          frame = ring_frame(
              p, OWN_MAC, sources[p], take_seq(sources[p]), express_length, 16'h88B8
          );
        send(p, frame, 0, start);
        clock[p] += real'(express_length + 24) * 8.0 / 3.0;
      end
    end
  end
endtask

// STRICT PRIORITY
// An express frame counts as queued 50 cycles after its byte 23 when it cuts through, and 96
// cycles after its last byte when it is held. An output that ends a frame while such a frame is
// queued and has not started must start an express frame next.
bit strict_priority;
int strict_output;

initial begin
  strict_priority = $test$plusargs("strict_priority");
  strict_output   = 3;
end

function automatic longint express_queued(int item);
  if (u_model.items[item].held) return u_model.items[item].in_last + 96;
  return u_model.items[item].in_header + 50;
endfunction

function automatic void output_frame_times(int port, output longint firsts[$],
                                           output longint lasts[$], output int epochs[$]);
  case (port)
    0: begin
      firsts = g_port[0].u_sink.frame_first_cycle;
      lasts  = g_port[0].u_sink.frame_last_cycle;
      epochs = g_port[0].u_sink.frame_epoch;
    end
    1: begin
      firsts = g_port[1].u_sink.frame_first_cycle;
      lasts  = g_port[1].u_sink.frame_last_cycle;
      epochs = g_port[1].u_sink.frame_epoch;
    end
    2: begin
      firsts = g_port[2].u_sink.frame_first_cycle;
      lasts  = g_port[2].u_sink.frame_last_cycle;
      epochs = g_port[2].u_sink.frame_epoch;
    end
    default: begin
      firsts = g_port[3].u_sink.frame_first_cycle;
      lasts  = g_port[3].u_sink.frame_last_cycle;
      epochs = g_port[3].u_sink.frame_epoch;
    end
  endcase
endfunction

function automatic void check_strict_priority();
  longint firsts[$];
  longint lasts[$];
  int epochs[$];
  int frame_at[longint];
  int checked;
  int waited;
  int worst;
  int passed_by;
  int f;
  longint queued;
  longint choice;
  output_frame_times(strict_output, firsts, lasts, epochs);
  foreach (firsts[k]) frame_at[firsts[k]] = k;

  // Every normal frame against the express frames that were queued when its output chose it
  foreach (u_model.items[n]) begin
    if (!u_model.items[n].matched || u_model.items[n].express) continue;
    if (u_model.items[n].out_port != strict_output || u_model.items[n].epoch != u_model.resets)
      continue;
    if (!frame_at.exists(u_model.items[n].out_first)) continue;
    f = frame_at[u_model.items[n].out_first];
    if (f == 0 || epochs[f-1] != epochs[f]) continue;
    choice = lasts[f-1];
    passed_by = 0;
    foreach (u_model.items[e]) begin
      if (!u_model.items[e].matched || !u_model.items[e].express) continue;
      if (u_model.items[e].out_port != strict_output || u_model.items[e].epoch != u_model.resets)
        continue;
      if (express_queued(
              e
          ) <= choice && u_model.items[e].out_first > u_model.items[n].out_first) begin
        passed_by++;
        $display("  express frame from input %0d, in at %0d, queued by %0d, out at %0d",
                 u_model.items[e].src_port, u_model.items[e].in_first, express_queued(e),
                 u_model.items[e].out_first);
      end
    end
    if (passed_by != 0)
      fail($sformatf(
           "normal frame from input %0d (in at %0d) started at %0d after the frame ending at %0d, ahead of %0d queued express frames",
           u_model.items[n].src_port,
           u_model.items[n].in_first,
           u_model.items[n].out_first,
           choice,
           passed_by
           ));
  end

  // The test means something only when express frames found their output busy
  checked = 0;
  waited  = 0;
  worst   = 0;
  foreach (u_model.items[e]) begin
    if (!u_model.items[e].matched || !u_model.items[e].express) continue;
    if (u_model.items[e].out_port != strict_output || u_model.items[e].epoch != u_model.resets)
      continue;
    queued = express_queued(e);
    checked++;
    if (u_model.items[e].out_first > queued) waited++;
    if (int'(u_model.items[e].out_first - queued) > worst)
      worst = int'(u_model.items[e].out_first - queued);
  end
  $display("strict priority: %0d express frames at output %0d, %0d waited, longest wait %0d cycles",
           checked, strict_output, waited, worst);
  if (waited < 3) fail("fewer than three express frames found their output busy");
endfunction

// Normal traffic from A, B and the interlink fills the host output three times over, and
// express frames come in between on each input.
task automatic test_express_priority();
  bit [127:0] value;
  bit [127:0] mask;
  bit [47:0] normal_sources[2];
  bit [47:0] express_sources[2];
  longint start;
  int length;
  bytes_t frame;
  classifier_checks = 1;
  learn_tables(1, 2);
  u_model.queue_drops_allowed = 1;
  strict_priority = 1;
  strict_output = PORT_HOST;
  normal_sources = '{node_mac(160), node_mac(161)};
  express_sources = '{node_mac(162), node_mac(163)};
  reg_write(`CRS_REG_MAXF_EXP, 32'd256);
  u_model.maxf_express = 256;

  value = 0;
  mask = 0;
  match_etype(value, mask, 16'h88B8);
  install_rule(0, value, mask, action_of(4'b1000, 1));

  start = cycle + 20;
  for (int p = 0; p < 3; p++) begin
    for (int k = 0; k < 160; k++) begin
      if ($urandom_range(7) == 0) begin
        length = 60 + $urandom_range(140);
        if (p == PORT_INTER) frame = make_frame(OWN_MAC, proxy_mac(2), length, 16'h88B8);
        else
          frame = ring_frame(
              p, OWN_MAC, express_sources[p], take_seq(express_sources[p]), length, 16'h88B8
          );
      end else begin
        length = 60 + $urandom_range(440);
        if (p == PORT_INTER) frame = make_frame(OWN_MAC, proxy_mac(1), length);
        else frame = ring_frame(p, OWN_MAC, normal_sources[p], take_seq(normal_sources[p]), length);
      end
      send(p, frame, 0, start);
    end
  end
endtask

// A check between 42 and 140 cycles from now can be called, and goes the same way throughout
function automatic bit police_callable(int rule);
  bit pass_early;
  bit pass_late;
  if (!u_model.police_clear(rule, cycle + 42, pass_early)) return 0;
  if (!u_model.police_clear(rule, cycle + 140, pass_late)) return 0;
  return pass_early == pass_late;
endfunction

// RANDOM RULES WITH POLICERS
// As the random rule test, with the police action on about half the rules and random
// (sigma, rho, C) on most of their policers. Frames go one at a time, and a frame whose
// policer check would fall inside the refill band is held back until it is clear. The first
// policed rule of each round keeps an empty policer, matches one field and sends to every
// output, so that every seed meets policer drops and not only those that drain a bucket.
task automatic test_cls_random_police();
  bit [127:0] value;
  bit [127:0] mask;
  bit [12:0] action;
  bit [47:0] das[5];
  bit [47:0] ring_sources[3];
  bit [15:0] types[4];
  bit [47:0] da;
  bit [47:0] sa;
  bytes_t frame;
  int index;
  int port;
  int rule;
  int length;
  int tries;
  int rho;
  int field;
  bit police;
  bit [3:0] egress;
  bit express;
  bit host_copy;
  bit skip_dup;
  bit drop;
  int sigma;
  int peak;
  bit [15:0] etype;
  bit vlan;
  int passed;
  express_room();
  learn_tables(2, 2);
  das = '{MCAST, BCAST, UNKNOWN_1, node_mac(1), OWN_MAC};
  ring_sources = '{node_mac(54), node_mac(55), node_mac(56)};
  types = '{16'h0800, 16'h88B8, 16'h86DD, 16'h88CC};

  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 8; k++) begin
      value  = 0;
      mask   = 0;
      police = k < 4;

      // A policed rule matches on one field at most, so that it sees a share of the traffic
      field  = $urandom_range(police ? (k == 0 ? 3 : 4) : 9);
      if (field == 0 || (!police && $urandom_range(2) == 0))
        match_da(value, mask, das[$urandom_range(4)]);
      if (field == 1 || (!police && $urandom_range(3) == 0))
        match_sa(value, mask, ring_sources[$urandom_range(2)]);
      if (field == 2 || (!police && $urandom_range(2) == 0))
        match_etype(value, mask, types[$urandom_range(3)]);
      if (field == 3 || (!police && $urandom_range(2) == 0))
        match_ingress(value, mask, $urandom_range(3));
      if (!police)
        for (int f = 0; f < 6; f++)
        if ($urandom_range(5) == 0) match_flag(value, mask, f, $urandom_range(1));
      egress = k == 0 ? 4'hF : 4'($urandom_range(1, 15));
      express = $urandom_range(3) == 0;
      host_copy = $urandom_range(4) == 0;
      skip_dup = $urandom_range(4) == 0;
      drop = !police && $urandom_range(9) == 0;
      action = action_of(egress, express, host_copy, skip_dup, drop, police);
      index = police ? 4 * round + k : 12 + $urandom_range(19);
      install_rule(index, value, mask, action);

      // Most policers get random values, the rest stay empty and drop every frame. A policed
      // rule on no field sees every frame behind the rules above it, so its policer is never
      // left empty, or no policed frame of the round could pass.
      if (action[`CRS_ACT_POLICE] && k != 0 && ($urandom_range(4) != 0 || field == 4)) begin
        rho   = 100 + $urandom_range(12000);
        sigma = 60 + $urandom_range(2000);
        peak  = rho + 1 + $urandom_range(2 * LINE_RATE);
        install_policer(index, sigma, rho, peak);
      end
    end

    for (int k = 0; k < 60; k++) begin
      port = $urandom_range(3);
      da = das[$urandom_range(4)];
      length = 60 + $urandom_range(100);
      if (port < 2) sa = ring_sources[$urandom_range(2)];
      etype = types[$urandom_range(3)];
      vlan  = $urandom_range(3) == 0;
      case (port)
        PORT_A, PORT_B: begin
          frame = ring_frame(port, da, sa, take_seq(sa), length, etype, vlan);
        end
        PORT_INTER: begin
          if (da == OWN_MAC) da = proxy_mac(2);
          frame = make_frame(da, proxy_mac(1), length, etype, 0, 0, 0, NET_ID, vlan);
        end
        default: frame = make_frame(da, OWN_MAC, length, etype, 0, 0, 0, NET_ID, vlan);
      endcase

      // Debits of earlier frames settled, and the check clear of the band for all of
      // the cycles in which byte 23 can arrive
      do @(posedge clk); while (!sources_idle());
      wait_cycles(70);
      rule  = u_model.rule_of(port, frame);
      tries = 0;
      while (!police_callable(
          rule
      )) begin
        tries++;
        if (tries > 50) begin
          fail($sformatf("rule %0d never left the refill band", rule));
          break;
        end
        wait_cycles(100);
      end
      send(port, frame);
    end
    drain();
  end

  passed = 0;
  for (int r = 0; r < `CRS_RULES; r++) passed += u_model.passed_wire[r].size();
  $display("policers passed %0d frames and dropped %0d", passed, u_model.policed_total);
  if (passed < 10 || u_model.policed_total < 10) fail("too few frames met a policer either way");
endtask

// QUEUE ADMISSION
task automatic admission_limits(int quota_express, int quota_normal, int maxf_express,
                                int maxf_normal);
  reg_write(`CRS_REG_QUOTA_EXP, 32'(quota_express));
  reg_write(`CRS_REG_QUOTA_NORM, 32'(quota_normal));
  reg_write(`CRS_REG_MAXF_EXP, 32'(maxf_express));
  reg_write(`CRS_REG_MAXF_NORM, 32'(maxf_normal));
  u_model.quota_express = quota_express;
  u_model.quota_normal  = quota_normal;
  u_model.maxf_express  = maxf_express;
  u_model.maxf_normal   = maxf_normal;
endtask

task automatic hold_output(int port, bit held);
  set_ready(port, held ? READY_NEVER : READY_LINE);
  u_model.output_held[port] = held;
endtask

// The stimulus reached the refusals it was built for
function automatic void admission_expect(int port, int express, int normal);
  int unsigned seen[2];
  seen[0] = u_model.count[64+8*port+`CRS_EV_DROP_EXPRESS];
  seen[1] = u_model.count[64+8*port+`CRS_EV_DROP_NORMAL];
  if (seen[0] != express || seen[1] != normal)
    fail($sformatf(
         "output %0d: the model refused %0d express and %0d normal frames, the stimulus aims at %0d and %0d",
         port,
         seen[0],
         seen[1],
         express,
         normal
         ));
endfunction

// Every output empty again
task automatic admission_drain();
  drain();
  for (int o = 0; o < 4; o++) if (!u_model.output_held[o]) u_model.admission_drained(o);
endtask

always @(posedge clk) u_model.admission_tick(cycle);

task automatic test_admission_classes();
  bit     [127:0] value;
  bit     [127:0] mask;
  bit     [ 47:0] s;
  bit     [ 31:0] drops  [2];
  bytes_t         frame;
  longint         start;
  int             length;
  classifier_checks = 1;
  s = node_mac(150);
  learn_tables(1, 1);
  u_model.admission_on = 1;
  value = 0;
  mask = 0;
  match_etype(value, mask, 16'h88B8);
  install_rule(0, value, mask, action_of(4'hF, 1));

  // Class quotas at a held output. An express frame of 150 bytes keeps 3 pages and reserves
  // 4, a normal frame of 250 bytes keeps 4 and reserves 5, so the fifth of each is refused.
  admission_limits(13, 18, 200, 300);
  hold_output(PORT_HOST, 1);
  start = cycle + 20;
  for (int k = 0; k < 5; k++)
    send(PORT_A, ring_frame(PORT_A, OWN_MAC, s, take_seq(s), 150, 16'h88B8), 0, start + 600 * k);
  for (int k = 0; k < 5; k++)
    send(PORT_INTER, make_frame(OWN_MAC, proxy_mac(1), 250), 0, start + 3000 + 900 * k);
  send(PORT_B, ring_frame(PORT_B, OWN_MAC, s, take_seq(s), 150, 16'h88B8), 0, start + 8000);
  wait_source_idle(PORT_B);
  wait_cycles(500);
  admission_expect(PORT_HOST, 2, 1);
  hold_output(PORT_HOST, 0);
  admission_drain();

  // A reservation stands until the last word. The host frame of 60 bytes stalls with 5 pages
  // reserved, and gives 4 back at its end.
  hold_output(PORT_INTER, 1);
  start = cycle + 20;
  for (int k = 0; k < 3; k++)
    send(PORT_A, ring_frame(PORT_A, proxy_mac(1), s, take_seq(s), 250), 0, start + 900 * k);
  send(PORT_HOST, make_frame(proxy_mac(1), OWN_MAC, 60), 0, start + 3000, 30, 4000);
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), s, take_seq(s), 60), 0, start + 4000);
  send(PORT_A, ring_frame(PORT_A, proxy_mac(1), s, take_seq(s), 60), 0, start + 9000);
  wait_source_idle(PORT_A);
  wait_source_idle(PORT_HOST);
  wait_cycles(500);
  admission_expect(PORT_INTER, 0, 1);
  hold_output(PORT_INTER, 0);
  admission_drain();

  // Free pages. Ten normal frames of 1,500 bytes keep 240 pages, so the eleventh finds fewer
  // than 25 free although its quota has room. An express frame still fits.
  admission_limits(13, 300, 200, 1536);
  hold_output(PORT_HOST, 1);
  start = cycle + 20;
  for (int k = 0; k < 11; k++)
    send(k % 2, ring_frame(k % 2, OWN_MAC, s, take_seq(s), 1500), 0, start + 2050 * k);
  send(PORT_INTER, make_frame(OWN_MAC, proxy_mac(1), 150, 16'h88B8), 0, start + 2050 * 11 + 2000);
  send(PORT_INTER, make_frame(OWN_MAC, proxy_mac(1), 100), 0, start + 2050 * 11 + 3000);
  wait_source_idle(PORT_A);
  wait_source_idle(PORT_B);
  wait_source_idle(PORT_INTER);
  wait_cycles(500);
  admission_expect(PORT_HOST, 2, 3);
  if (u_model.admission_unsure != 0)
    fail($sformatf("%0d admissions at held outputs could not be called", u_model.admission_unsure));
  hold_output(PORT_HOST, 0);
  admission_drain();

  // Both classes into refusal under load, where the outcome depends on timing. Every missing
  // frame must be counted in its class.
  admission_limits(13, 18, 200, 300);
  start = cycle + 20;
  for (int p = 0; p < 3; p++) begin
    for (int k = 0; k < 100; k++) begin
      if (k % 12 < 3) begin
        if (p == PORT_INTER) frame = make_frame(OWN_MAC, proxy_mac(1), 100, 16'h88B8);
        else
          frame = ring_frame(
              p, OWN_MAC, node_mac(151 + p), take_seq(node_mac(151 + p)), 100, 16'h88B8
          );
      end else begin
        length = 60 + $urandom_range(190);
        if (p == PORT_INTER) frame = make_frame(OWN_MAC, proxy_mac(1), length);
        else frame = ring_frame(p, OWN_MAC, node_mac(151 + p), take_seq(node_mac(151 + p)), length);
      end
      send(p, frame, 0, start);
    end
  end
  admission_drain();
  reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * PORT_HOST + `CRS_EV_DROP_EXPRESS)), drops[0]);
  reg_read(12'(`CRS_REG_COUNTER + 4 * (64 + 8 * PORT_HOST + `CRS_EV_DROP_NORMAL)), drops[1]);
  $display("host output refused %0d express and %0d normal frames in all", drops[0], drops[1]);
  if (drops[0] < 3 || drops[1] < 3) fail("the load did not drive both classes into refusal");
  admission_limits(64, 192, 1536, 1536);
  learn_tables(1, 1);
endtask

task automatic run_classifier_test(string name, output bit found);
  found = 1;
  case (name)
    "cls_fields": test_cls_fields();
    "cls_priority": test_cls_priority();
    "cls_actions": test_cls_actions();
    "cls_commit_traffic": test_cls_commit_traffic();
    "cls_random": test_cls_random();
    "cls_registers": test_cls_registers();
    "cls_policer": test_cls_policer();
    "express_latency": test_express_latency(200);
    "express_latency_60": test_express_latency(60);
    "express_priority": test_express_priority();
    "cls_random_police": test_cls_random_police();
    "admission_classes": test_admission_classes();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
