// RING OF 64 NODES WITH A STUDY POPULATION
// Node n takes member n of the population and its eleven proxies members n + 64, n + 128 and on,
// so the first round of frames below sends the members in population order.
localparam int POPULATION_PROXIES = 11;
localparam int HISTORY_SLOTS = 4 * (1 << `CRS_HIST_ROW_W) + `CRS_STASH;

bit [47:0] members[$];

function automatic bit [47:0] pick_member_da();
  int pick;
  pick = $urandom_range(99);
  if (pick < 40) return MCAST;
  if (pick < 50) return BCAST;
  if (pick < 75) return UNKNOWN;
  if (pick < 88) return members[$urandom_range(members.size()-1)];
  return OWN_MAC;
endfunction

task automatic history_window_read(int slot, output bit valid, output bit [47:0] mac);
  bit [31:0] value;
  bit [31:0] words[3];
  longint start;
  reg_write(`CRS_REG_TBL_CMD, {5'd0, 11'(slot), 14'd0, 2'(`CRS_TBL_HISTORY)});
  start = cycle;
  do begin
    reg_read(`CRS_REG_TBL_CMD, value);
    if (cycle - start > 200) begin
      fail($sformatf("TBL_CMD busy for over 200 cycles on history slot %0d", slot));
      break;
    end
  end while (value[`CRS_TBL_CMD_BUSY]);
  for (int k = 0; k < 3; k++) reg_read(12'(`CRS_REG_TBL_DATA + 4 * k), words[k]);
  valid = words[0][0];
  mac   = {words[2][15:0], words[1]};
endtask

// Every source with an intact copy at the block is held once, in a candidate slot or the stash
task automatic check_history_members();
  bit intact[bit [47:0]];
  int seen[bit [47:0]];
  int way_entries[5];
  bit valid;
  bit candidate;
  bit [47:0] mac;
  int rows;
  rows = 1 << `CRS_HIST_ROW_W;
  for (int p = 0; p < 2; p++)
    foreach (in_log[p][f])
      if (!in_log[p][f].bad && tag_at(in_log[p][f].data) >= 0)
        intact[mac_at(in_log[p][f].data, 6)] = 1;
  foreach (way_entries[w]) way_entries[w] = 0;
  phase = "history table window";
  for (int slot = 0; slot < HISTORY_SLOTS; slot++) begin
    history_window_read(slot, valid, mac);
    if (!valid) continue;
    way_entries[slot/rows]++;
    seen[mac] = seen.exists(mac) ? seen[mac] + 1 : 1;
    candidate = slot >= 4 * rows;
    for (int w = 0; w < 4; w++)
    if (slot == w * rows + crs_table_hash_pkg::table_row(mac, w, `CRS_HIST_ROW_W)) candidate = 1;
    if (!candidate)
      fail($sformatf("history slot %0d holds %012h outside its candidates", slot, mac));
    if (!intact.exists(mac))
      fail($sformatf("history slot %0d holds %012h, never seen intact", slot, mac));
  end
  foreach (intact[m]) begin
    if (!seen.exists(m)) fail($sformatf("history lost source %012h", m));
    else if (seen[m] > 1) fail($sformatf("history holds %012h %0d times", m, seen[m]));
  end
  $display("RING history entries %0d of %0d sources, per way %0d %0d %0d %0d, stash %0d",
           seen.size(), intact.size(), way_entries[0], way_entries[1], way_entries[2],
           way_entries[3], way_entries[4]);
endtask

task automatic test_ring_population(string kind);
  int frames;
  int length;
  int node;
  if (!$value$plusargs("frames=%d", frames)) frames = 400;
  if (!crs_table_hash_pkg::population(kind, longint'(seed), members)) begin
    fail($sformatf("no population %s", kind));
    return;
  end
  foreach (members[k])
    if (members[k] inside {OWN_MAC, UNKNOWN})
      fail($sformatf("population member %0d is an address the test uses", k));
  bring_up(1);
  for (int n = 0; n < NODES; n++) begin
    u_ring.set_node_mac(n, members[n]);
    for (int i = 0; i < POPULATION_PROXIES; i++) u_ring.add_proxy(n, members[NODES*(i+1)+n]);
  end

  // The two links into the block lose and corrupt 1% each, every other link 0.02%
  u_ring.set_all_links(20, 200, 200);
  for (int d = 0; d < 2; d++) begin
    u_ring.set_link(0, d, 20, 10000, 10000);
    u_ring.set_link(NODES, d, 20, 10000, 10000);
  end

  phase = "one minimum frame from every source";
  foreach (members[s]) begin
    u_ring.send_frame(s % NODES, s / NODES - 1, pick_member_da(), 60, $urandom_range(3
                      ) == 0 ? 16'hA064 : 16'h0000);
    wait_cycles(250);
  end

  phase = "mixed frames";
  for (int k = 0; k < frames; k++) begin
    node   = $urandom_range(NODES - 1);
    length = pick_length();
    u_ring.send_frame(node, int'($urandom_range(POPULATION_PROXIES)) - 1, pick_member_da(), length,
                      $urandom_range(3) == 0 ? 16'hA064 : 16'h0000);
    wait_cycles(wire_cycles(length) * 5 / 3);
  end
  drain();
  read_counters();
  report_counters();
  check_ring_delivery(members.size());
  expect_counter("STASH_OVF", global_counter(`CRS_EV_STASH_OVF), 0);
  check_history_members();
endtask

function automatic bit is_ring_placement_test(string name);
  return name inside {"ring_768_grid", "ring_768_random"};
endfunction

task automatic run_ring_placement_test(string name);
  case (name)
    "ring_768_grid": test_ring_population("grid_blocks");
    "ring_768_random": test_ring_population("random");
    default: fail("no such placement test");
  endcase
endtask
