// FIVE SOURCES IN ONE HISTORY SET
// Four sources fill the four candidate slots of one history set, and the fifth arrives while
// one of them is in the middle of a burst, so a live entry must move to the stash and keep its
// window. Both links into the block lose and corrupt 1%.
localparam bit [47:0] CROWD_SOURCE_BASE = 48'h02_4E_5A_00_00_00;
localparam int CROWD_SOURCES = 5;
localparam int CROWD_ROUNDS = 6;
localparam int CROWD_BURST = 24;

int crowd_node[CROWD_SOURCES] = '{3, 17, 30, 44, 58};

function automatic bit [47:0] crowd_da();
  int pick;
  pick = $urandom_range(99);
  if (pick < 40) return MCAST;
  if (pick < 50) return BCAST;
  if (pick < 75) return UNKNOWN;
  if (pick < 90) return u_ring.node_mac[$urandom_range(NODES - 1)];
  return OWN_MAC;
endfunction

task automatic crowd_frame(int source);
  u_ring.send_frame(crowd_node[source], -1, crowd_da(), 60 + $urandom_range(40));
endtask

task automatic test_history_crowd();
  bit [47:0] macs[$];
  int burster;
  int newcomer;

  bring_up(1);
  crs_table_hash_pkg::colliding_macs(CROWD_SOURCE_BASE, `CRS_HIST_ROW_W, CROWD_SOURCES, macs);
  if (macs.size() != CROWD_SOURCES)
    fail($sformatf("only %0d sources share the rows of %012x", macs.size(), CROWD_SOURCE_BASE));

  // Shared rows
  foreach (macs[s]) begin
    int rows[4];
    for (int w = 0; w < 4; w++) begin
      rows[w] = crs_table_hash_pkg::table_row(macs[s], w, `CRS_HIST_ROW_W);
      if (rows[w] != crs_table_hash_pkg::table_row(macs[0], w, `CRS_HIST_ROW_W))
        fail($sformatf("crowd source %012x has row %02x in way %0d", macs[s], rows[w], w));
    end
    $display("crowd source %0d %012x, history rows %02x %02x %02x %02x", s, macs[s], rows[0],
             rows[1], rows[2], rows[3]);
  end
  foreach (crowd_node[s]) u_ring.set_node_mac(crowd_node[s], macs[s]);
  u_ring.set_all_links(20, 0, 0);
  for (int d = 0; d < 2; d++) begin
    u_ring.set_link(0, d, 20, 10000, 10000);
    u_ring.set_link(NODES, d, 20, 10000, 10000);
  end

  // Each round the newcomer is the source that has been quiet longest
  for (int round = 0; round < CROWD_ROUNDS; round++) begin
    phase = $sformatf("crowd round %0d", round);
    burster  = round % CROWD_SOURCES;
    newcomer = (round + 4) % CROWD_SOURCES;
    for (int s = 0; s < CROWD_SOURCES; s++) begin
      if (s == newcomer) continue;
      crowd_frame(s);
      wait_cycles(250);
    end
    for (int k = 0; k < CROWD_BURST; k++) begin
      crowd_frame(burster);
      if (k == CROWD_BURST / 2) crowd_frame(newcomer);
      wait_cycles(240);
    end
    for (int s = 0; s < CROWD_SOURCES; s++) begin
      crowd_frame(s);
      wait_cycles(250);
    end
  end
  drain();
  read_counters();
  report_counters();
  check_ring_delivery(CROWD_SOURCES);

  // A stash entry shows that the five really share their rows in the design
  if (hist_stash[11:8] == 0)
    fail("five sources of one history set never put an entry in the stash");
  expect_counter("STASH_OVF", global_counter(`CRS_EV_STASH_OVF), 0);
endtask

function automatic bit is_ring_table_test(string name);
  return name inside {"history_crowd"};
endfunction

task automatic run_ring_table_test(string name);
  case (name)
    "history_crowd": test_history_crowd();
    default: fail("no such table test");
  endcase
endtask
