  // SWEEP TESTS
  // Removal bound of the specification for a proxy entry past its forget time, in cycles
  localparam longint PROXY_SWEEP_LIMIT = 23600;

  // Candidate rows come from the design's own hash module, so these tests follow its function.
  logic [47:0] hash_mac;
  wire [`CRS_PROXY_ROW_W-1:0] hash_row[4];

  for (genvar w = 0; w < 4; w++) begin : g_hash
    crs_hash_mac #(
        .ROW_W(`CRS_PROXY_ROW_W),
        .WAY  (w)
    ) u_hash (
        .mac(hash_mac),
        .row(hash_row[w])
    );
  end

  task automatic proxy_rows(logic [47:0] mac, output int rows[4]);
    hash_mac = mac;
    #1;
    for (int w = 0; w < 4; w++) rows[w] = int'(hash_row[w]);
  endtask

  // Way slot of a live proxy among its candidates, or -1
  task automatic find_in_ways(logic [47:0] mac, output int slot);
    logic [31:0] words[WORDS];
    int rows[4];
    proxy_rows(mac, rows);
    slot = -1;
    for (int w = 0; w < 4; w++) begin
      read_slot(`CRS_TBL_PROXY, w * `CRS_PROXY_ROWS + rows[w], words);
      if (words[0] != 0 && {words[2][15:0], words[1]} == mac) slot = w * `CRS_PROXY_ROWS + rows[w];
    end
  endtask

  task automatic slot_mac(int slot, output logic [47:0] mac, output bit live);
    logic [31:0] words[WORDS];
    read_slot(`CRS_TBL_PROXY, slot, words);
    live = words[0] != 0;
    mac = {words[2][15:0], words[1]};
  endtask

  // Frames on one input, one every period cycles, until the flag drops.
  task automatic paced_frames(int port, longint period, logic [47:0] sources[$], ref bit run);
    int seq = 0;
    longint start;
    while (run) begin
      start = cycle;
      if (port == 3) frame(3, FAR_MAC, OWN_MAC, 16'(seq), 16'h0800, 1'b0);
      else frame(port, FAR_MAC, sources[seq % sources.size()], 16'(seq), 16'h0800, port < 2);
      seq++;
      while (run && cycle - start < period) @(negedge clk);
    end
  endtask

  // Proxies age out while relocation, back-to-back walks and table reads want every RAM cycle that
  // lookups leave, and the inputs carry frames at the rate the ports allow. One proxy is held in
  // the stash behind four candidates as young as itself, so relocation reads it in every idle slot
  // and never finds a place. Every other proxy ages out at one tick, so the walk finds almost every
  // row empty and reads rows back to back. The slots of the watched proxies, spread over the rows,
  // are read in turn until each is empty, which must happen within the specification's removal
  // bound.
  task automatic test_sweep_starve();
    localparam int FILL = 470;
    localparam int TARGETS = 16;
    localparam int WAY_SLOTS = 4 * `CRS_PROXY_ROWS;
    logic [47:0] targets[$];
    logic [47:0] keepers[$];
    logic [47:0] ring_sources[$];
    logic [47:0] occupant[int];
    logic [47:0] keeper;
    int watched_slots[$];
    longint removed_at[int];
    logic [47:0] mac;
    bit known[logic [47:0]];
    bit live;
    bit full;
    int rows[4];
    int slot;
    int walks;
    bit run;
    longint expired_at;
    longint took;
    logic [31:0] words[WORDS];

    // every proxy learned in one tick, the first few watched
    pulse_tick();
    while (known.size() < FILL) begin
      mac = {16'h0200, 32'($urandom)};
      if (known.exists(mac)) continue;
      known[mac] = 1'b1;
      if (targets.size() < TARGETS) targets.push_back(mac);
      frame(2, FAR_MAC, mac, 16'd0, 16'h0800, 1'b0);
    end
    repeat (400) @(negedge clk);
    for (slot = 0; slot < WAY_SLOTS; slot++) begin
      slot_mac(slot, mac, live);
      if (live) occupant[slot] = mac;
    end

    // a new proxy whose four candidate slots are taken waits in the stash
    keeper = '0;
    for (int tries = 0; tries < 100000 && keeper == '0; tries++) begin
      mac = {16'h0200, 32'($urandom)};
      if (known.exists(mac)) continue;
      proxy_rows(mac, rows);
      full = 1'b1;
      for (int w = 0; w < 4; w++) if (!occupant.exists(w * `CRS_PROXY_ROWS + rows[w])) full = 1'b0;
      if (full) keeper = mac;
    end
    if (keeper == '0) fail("no MAC found whose candidate slots are all taken");
    frame(2, FAR_MAC, keeper, 16'd0, 16'h0800, 1'b0);
    repeat (100) @(negedge clk);
    find_in_stash(keeper, slot);
    if (slot < 0)
      fail($sformatf("proxy %012x with four candidates taken is not in the stash", keeper));
    for (int w = 0; w < 4; w++) keepers.push_back(occupant[w*`CRS_PROXY_ROWS+rows[w]]);

    // watched proxies in way slots that are not candidates of the stash entry
    foreach (targets[i]) begin
      find_in_ways(targets[i], slot);
      if (slot < 0 || slot == (slot / `CRS_PROXY_ROWS) * `CRS_PROXY_ROWS
          + rows[slot / `CRS_PROXY_ROWS])
        continue;
      watched_slots.push_back(slot);
    end
    if (watched_slots.size() < TARGETS / 2)
      fail($sformatf("only %0d watched proxies sit in way slots of their own",
                     watched_slots.size()));

    // The candidates and then the stash entry are refreshed one tick later, so no candidate is ever
    // older than the stash entry, and all of them outlive the tick that ages everything else out.
    pulse_tick();
    foreach (keepers[i]) frame(2, FAR_MAC, keepers[i], 16'd1, 16'h0800, 1'b0);
    frame(2, FAR_MAC, keeper, 16'd1, 16'h0800, 1'b0);
    repeat (50) @(negedge clk);
    proxy_forget = 16'd2;
    foreach (watched_slots[i]) begin
      slot_mac(watched_slots[i], mac, live);
      if (!live) fail($sformatf("watched slot %0d emptied before its proxy aged out",
                                watched_slots[i]));
    end
    for (int n = 0; n < 16; n++) ring_sources.push_back(48'h02_00_00_60_00_00 | 48'(n));

    run = 1'b1;
    walks = 0;
    fork
      paced_frames(0, 224, ring_sources, run);
      paced_frames(1, 224, ring_sources, run);
      paced_frames(2, 224, keepers, run);
      paced_frames(3, 60, ring_sources, run);
      begin
        while (run) begin
          int done_before = walk_done_count;
          start_walk();
          sup_proxy_ready = 1'b1;
          while (run && walk_done_count == done_before) @(negedge clk);
          sup_proxy_ready = 1'b0;
          if (walk_done_count != done_before) walks++;
        end
      end
      begin
        repeat (100) @(negedge clk);
        pulse_tick();
        expired_at = cycle;
        while (removed_at.size() < watched_slots.size() &&
               cycle - expired_at <= PROXY_SWEEP_LIMIT) begin
          foreach (watched_slots[i]) begin
            if (removed_at.exists(i)) continue;
            read_slot(`CRS_TBL_PROXY, watched_slots[i], words);
            if (words[0] == 0) removed_at[i] = cycle - expired_at;
          end
        end
        took = 0;
        foreach (removed_at[i]) if (removed_at[i] > took) took = removed_at[i];
        run = 1'b0;
      end
    join
    repeat (200) @(negedge clk);

    $display("%0d of %0d watched proxies removed, the last %0d cycles after they expired",
             removed_at.size(), watched_slots.size(), took);
    $display("%0d walks ran meanwhile, limit %0d cycles", walks, PROXY_SWEEP_LIMIT);
    foreach (watched_slots[i]) begin
      if (!removed_at.exists(i))
        fail($sformatf("proxy in slot %0d not removed within %0d cycles", watched_slots[i],
                       PROXY_SWEEP_LIMIT));
    end
    if (walks < 1) fail("no walk ended beside the sweep");
    find_in_stash(keeper, slot);
    if (slot < 0) begin
      find_in_ways(keeper, slot);
      $display("stash entry %012x now in slot %0d", keeper, slot);
      for (int w = 0; w < 4; w++) begin
        slot_mac(w * `CRS_PROXY_ROWS + rows[w], mac, live);
        $display("candidate %0d: %0d %012x, was %012x", w, live, mac, keepers[w]);
      end
      fail($sformatf("stash entry %012x left the stash, so relocation stopped", keeper));
    end
  endtask
