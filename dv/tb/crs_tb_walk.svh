// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// WALK MARK THROUGH THE STASH
// Forty holder proxies fill the first rows of way 0, so that each walk spends thousands of cycles
// below the rows of a set of five proxies that share all four candidate rows. After one round
// without changes, the fourth member is learned while the next walk runs and the fifth waits in
// the stash. Ticks are long, so that every stamp written in the first cycles of a round is the
// same. At the start of the round after that the other members are refreshed first and the one in
// the stash last, which leaves the fourth member the only entry older than it, and relocation
// swaps the two. After that round the fourth member is refreshed, becomes the youngest and is
// swapped back into a way. No op touches it during the round that follows, which has the parity
// of the round it was learned in, so that round must carry it like every other proxy.
localparam int SWAP_TICK = 3000;
localparam int SWAP_INTERVAL = 6;  // ticks, so that each round settles before the next
localparam int SWAP_HOLDERS = 40;
localparam int SWAP_SET_ROW = 64;  // lowest candidate row of the set in any way

task automatic swap_find_macs(output bit [47:0] holders[$], output bit [47:0] set[$]);
  bit [47:0] base;
  bit [47:0] mac;
  bit [47:0] members[$];
  bit taken[int];
  bit far;
  int row;
  holders.delete();
  for (int index = 1000; holders.size() < SWAP_HOLDERS && index < 100000; index++) begin
    mac = proxy_mac(index);
    row = table_row(mac, 0, WIDE_ROWS);
    if (row < SWAP_HOLDERS && !taken.exists(row)) begin
      taken[row] = 1;
      holders.push_back(mac);
    end
  end
  if (holders.size() < SWAP_HOLDERS) fail("too few holder proxies found");
  base = '0;
  for (int index = 200000; base == '0 && index < 300000; index++) begin
    mac = proxy_mac(index);
    far = 1;
    for (int w = 0; w < 4; w++) if (table_row(mac, w, WIDE_ROWS) < SWAP_SET_ROW) far = 0;
    if (far) base = mac;
  end
  if (base == '0) fail("no proxy with every candidate row past the holders");
  colliding_macs(base, WIDE_ROWS, 4, members);
  set.delete();
  set.push_back(base);
  for (int i = 0; i < 4; i++) set.push_back(members[i]);
endtask

task automatic swap_refresh(bit [47:0] mac);
  send(PORT_INTER, make_frame(UNKNOWN_2, mac, 64));
  wait_source_idle(PORT_INTER);
endtask

task automatic test_sup_walk_swap();
  bit [47:0] holders[$];
  bit [47:0] set[$];
  bit [47:0] marked;
  bit [47:0] waiting;
  bit [31:0] words[10];
  int slot;
  swap_find_macs(holders, set);
  marked  = set[3];
  waiting = set[4];
  // Proxies learned before the rounds start have counters that the model can predict
  learn_tables(1, 0);
  foreach (holders[i]) swap_refresh(holders[i]);
  for (int i = 0; i < 3; i++) swap_refresh(set[i]);
  start_rounds(SWAP_TICK, SWAP_INTERVAL);
  wait_sup_rounds(1);

  // Next round, walk held in the holder rows
  wait_sup_rounds(1);
  swap_refresh(marked);
  for (int i = 0; i < 3; i++) swap_refresh(set[i]);
  swap_refresh(waiting);
  find_entry(`CRS_TBL_PROXY, waiting, slot, words);
  if (slot < 4 * WIDE_ROWS)
    fail($sformatf("fifth set member %012h in slot %0d, not the stash", waiting, slot));

  // Round after, the marked member swapped into the stash ahead of the walk
  wait_sup_rounds(1);
  for (int i = 0; i < 3; i++) swap_refresh(set[i]);
  swap_refresh(waiting);
  wait_cycles(2 * SWAP_TICK);
  find_entry(`CRS_TBL_PROXY, marked, slot, words);
  if (slot < 4 * WIDE_ROWS)
    fail($sformatf(
         "set member %012h learned in the round before was not swapped into the stash", marked));

  // Between rounds, swapped back into a way
  swap_refresh(marked);
  wait_cycles(400);
  find_entry(`CRS_TBL_PROXY, marked, slot, words);
  if (slot < 0 || slot >= 4 * WIDE_ROWS)
    fail($sformatf("set member %012h in slot %0d, not swapped back into a way", marked, slot));

  // Round with the marked parity again, checked with every other round at the end
  wait_sup_rounds(1);
  stop_rounds();
endtask

task automatic run_walk_test(string name, output bit found);
  found = 1;
  case (name)
    "sup_walk_swap": test_sup_walk_swap();
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
