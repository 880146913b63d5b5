// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// TABLE FILLS
// A population of the placement study arrives in its own order, back to back on one input. Ring
// frames from all 768 members fill the history and the node table, which keeps the first 256 and
// refuses the rest at its limit. Interlink frames from the first 512 then fill the proxy table.
// Between two frames the lookup has about a hundred idle slots, so relocation settles before
// every insert, as the model's exact history placement assumes.
localparam int FILL_SOURCES = crs_table_hash_pkg::POPULATION_SIZE;
localparam int FILL_STASH_SLOTS = 8;

bit [47:0] fill_macs[$];

// Slot and MAC of every valid entry of a table, read through the table window
task automatic fill_read_table(int table_index, output bit [47:0] held[int]);
  window_t words;
  int rows;
  rows = table_rows(table_index);
  held.delete();
  for (int slot = 0; slot < 4 * rows + FILL_STASH_SLOTS; slot++) begin
    table_window_read(table_index, slot, words);
    if (words[0][0]) held[slot] = window_mac(words);
  end
endtask

// Every member once, in a candidate slot or the stash, and nothing else
function automatic void fill_check_members(string name, int table_index, bit [47:0] held[int],
                                           int first, int last);
  int rows;
  int way_entries[5];
  int seen[bit [47:0]];
  bit member[bit [47:0]];
  bit candidate;
  rows = table_rows(table_index);
  for (int k = first; k <= last; k++) member[fill_macs[k]] = 1;
  foreach (way_entries[w]) way_entries[w] = 0;
  foreach (held[slot]) begin
    way_entries[slot/rows]++;
    if (!member.exists(held[slot])) begin
      fail($sformatf("%s table slot %0d holds %012h, which is not a member", name, slot, held[slot]
           ));
      continue;
    end
    seen[held[slot]] = seen.exists(held[slot]) ? seen[held[slot]] + 1 : 1;
    candidate = slot >= 4 * rows;
    for (int w = 0; w < 4; w++)
    if (slot == w * rows + table_row(held[slot], w, rows)) candidate = 1;
    if (!candidate)
      fail($sformatf("%s table slot %0d holds %012h outside its candidates", name, slot, held[slot]
           ));
  end
  foreach (member[mac]) begin
    if (!seen.exists(mac)) fail($sformatf("%s table lost member %012h", name, mac));
    else if (seen[mac] > 1) fail($sformatf("%s table holds %012h %0d times", name, mac, seen[mac]));
  end
  $display("FILL %s table: %0d entries per way %0d %0d %0d %0d, stash %0d", name, held.size(),
           way_entries[0], way_entries[1], way_entries[2], way_entries[3], way_entries[4]);
endfunction

// Each history slot and stash slot holds what the model's exact placement puts there
task automatic fill_check_history(bit [47:0] held[int]);
  int differ;
  bit expected_valid;
  bit [47:0] expected;
  u_model.now = cycle;
  u_model.hist_exact_settle();
  differ = 0;
  for (int slot = 0; slot < 4 * WIDE_ROWS + FILL_STASH_SLOTS; slot++) begin
    if (slot < 4 * WIDE_ROWS) begin
      expected_valid = u_model.hist_slot.exists(slot) && u_model.hist_live(u_model.hist_slot[slot]);
      expected = expected_valid ? u_model.hist_slot[slot] : 48'd0;
    end else begin
      expected_valid = u_model.hist_stash_used[slot-4*WIDE_ROWS] &&
          u_model.hist_live(u_model.hist_stash[slot-4*WIDE_ROWS]);
      expected = expected_valid ? u_model.hist_stash[slot-4*WIDE_ROWS] : 48'd0;
    end
    if (held.exists(slot) == expected_valid && (!expected_valid || held[slot] == expected))
      continue;
    differ++;
    if (differ <= 5)
      fail($sformatf(
           "history slot %0d holds %s, the model places %s there",
           slot,
           held.exists(
               slot
           ) ? $sformatf(
               "%012h", held[slot]
           ) : "nothing",
           expected_valid ? $sformatf(
               "%012h", expected
           ) : "nothing"
           ));
  end
  if (differ > 5) fail($sformatf("%0d history slots differ from the model", differ));
endtask

task automatic test_fill(string kind);
  bit [47:0] held[int];
  bit [31:0] stash;
  longint start;
  if (!crs_table_hash_pkg::population(kind, longint'(seed), fill_macs)) begin
    fail($sformatf("no population %s", kind));
    return;
  end
  foreach (fill_macs[k])
    if (fill_macs[k] inside {OWN_MAC, UNKNOWN_1})
      fail($sformatf("population member %0d is an address the test uses", k));
  table_timing();
  if (u_model.history.size() != 0) fail("history entries before the test");
  u_model.history_exact = 1;

  phase = "ring frames from every member";
  start = cycle + 10;
  foreach (fill_macs[k])
    send(PORT_A, ring_frame(PORT_A, UNKNOWN_1, fill_macs[k], take_seq(fill_macs[k])), 0, start);
  drain();

  phase = "interlink frames from the first 512 members";
  start = cycle + 10;
  for (int k = 0; k < `CRS_PROXY_ENTRIES; k++)
    send(PORT_INTER, make_frame(UNKNOWN_1, fill_macs[k], 60), 0, start);
  drain();

  // The node table is full after the first 256 members, and no proxy is refused
  phase = "table windows";
  expect_count(`CRS_EV_GLOBAL_BASE + `CRS_EV_NODE_REFUSED, FILL_SOURCES - `CRS_NODE_ENTRIES);
  expect_count(`CRS_EV_GLOBAL_BASE + `CRS_EV_PROXY_REFUSED, 0);
  expect_count(`CRS_EV_GLOBAL_BASE + `CRS_EV_STASH_OVF, 0);
  reg_read(`CRS_REG_HIST_STASH, stash);
  $display("FILL %s: history stash high-water %0d of 8, the model's %0d, overwrites %0d", kind,
           stash[11:8], u_model.hist_stash_high, u_model.history_overwrites);
  if (stash[11:8] != u_model.hist_stash_high)
    fail($sformatf(
         "HIST_STASH high-water %0d, the model's %0d", stash[11:8], u_model.hist_stash_high));

  fill_read_table(`CRS_TBL_NODE, held);
  fill_check_members("node", `CRS_TBL_NODE, held, 0, `CRS_NODE_ENTRIES - 1);
  fill_read_table(`CRS_TBL_PROXY, held);
  fill_check_members("proxy", `CRS_TBL_PROXY, held, 0, `CRS_PROXY_ENTRIES - 1);
  fill_read_table(`CRS_TBL_HISTORY, held);
  fill_check_members("history", `CRS_TBL_HISTORY, held, 0, FILL_SOURCES - 1);
  fill_check_history(held);
endtask

// TEST SELECTION
task automatic run_placement_test(string name, output bit found);
  found = 1;
  case (name)
    "fill_ring_768": test_fill("ring_768");
    "fill_grid_blocks": test_fill("grid_blocks");
    "fill_grid_nodes": test_fill("grid_nodes");
    "fill_sequential": test_fill("sequential");
    "fill_stride_2": test_fill("stride_2");
    "fill_stride_16": test_fill("stride_16");
    "fill_stride_256": test_fill("stride_256");
    "fill_random": test_fill("random");
    default: found = 0;
  endcase
endtask

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
