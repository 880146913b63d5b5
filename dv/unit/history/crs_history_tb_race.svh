  // SET RACE
  // Two new sources of one set commit within the bypass window. The second must not pick the
  // slot the first is still writing, so every source keeps its own window and nothing overflows.
  // The stash count at the end shows that the keys really share their four rows.
  task automatic race_round(logic [47:0] macs[$], int live, int gap);
    logic [15:0] seqs[$];
    int want_fill;
    foreach (macs[i]) seqs.push_back(16'($urandom));

    for (int k = 0; k < live; k++) begin
      frame(k % 2, macs[k], seqs[k], ALL_DIRS, 1, HIST_AT + 3);
      drain();
    end

    test_op(0, macs[live], seqs[live], ALL_DIRS, HIST_AT + 3);
    test_op(1, macs[live+1], seqs[live+1], ALL_DIRS, 2);
    end_op(0, macs[live], seqs[live], 1, 2);
    end_op(1, macs[live+1], seqs[live+1], 1, gap);
    drain();

    want_fill = live + 2 - `CRS_WAYS;
    if (want_fill < 0) want_fill = 0;
    if (int'(stash_fill) != want_fill)
      fail($sformatf(
           "stash holds %0d entries after %0d keys of one set, %0d expected",
           stash_fill,
           live + 2,
           want_fill
           ));

    for (int k = 0; k < live + 2; k++)
      expect_dup((k + 1) % 2, macs[k], seqs[k], DIR_FWD, DIR_FWD, 1'b0);
  endtask

  task automatic test_set_race();
    logic [47:0] macs[$];
    logic [47:0] base;
    int row_bits;
    row_bits = use_small ? SMALL_ROW_W : 8;
    for (int round = 0; round < 24; round++) begin
      base = random_mac();
      crs_table_hash_pkg::colliding_macs(base, row_bits, `CRS_WAYS + 2, macs);
      race_round(macs, round % 2 == 0 ? `CRS_WAYS : `CRS_WAYS - 1, 2 + 2 * ((round / 2) % 3));
      rst_cycle();
    end
  endtask

  // SET RACE WITH AGES
  // One set is filled one key per tick, so every entry has its own age. Two new keys then race,
  // and more keys follow until the stash has been overwritten a few times. A small model of the
  // set places each key by the specification's rule (free way, else the oldest way entry to the
  // stash, else the oldest stash entry overwritten), with the second racer barred from the first
  // racer's way. Every key the model overwrites is dropped from the window model at once, so the
  // probes at the end demand exactly the predicted losses.
  logic [47:0] set_way_key  [`CRS_WAYS];
  longint      set_way_stamp[`CRS_WAYS];
  bit          set_way_used [`CRS_WAYS];
  logic [47:0] set_stash_key[$];
  longint      set_stash_stamp[$];
  int          set_overflows;

  function automatic void set_place(logic [47:0] mac, int barred);
    int way;
    int oldest;
    way = -1;
    for (int w = 0; w < `CRS_WAYS; w++)
      if (!set_way_used[w] && w != barred && way < 0) way = w;
    if (way < 0) begin
      for (int w = 0; w < `CRS_WAYS; w++)
        if (w != barred && (way < 0 || set_way_stamp[w] < set_way_stamp[way])) way = w;
      if (set_stash_key.size() == STASH) begin
        oldest = 0;
        foreach (set_stash_stamp[s]) if (set_stash_stamp[s] < set_stash_stamp[oldest]) oldest = s;
        model_table.delete(set_stash_key[oldest]);
        set_stash_key.delete(oldest);
        set_stash_stamp.delete(oldest);
        set_overflows++;
      end
      set_stash_key.push_back(set_way_key[way]);
      set_stash_stamp.push_back(set_way_stamp[way]);
    end
    set_way_used[way]  = 1;
    set_way_key[way]   = mac;
    set_way_stamp[way] = ticks;
  endfunction

  function automatic int set_way_of(logic [47:0] mac);
    for (int w = 0; w < `CRS_WAYS; w++) if (set_way_used[w] && set_way_key[w] == mac) return w;
    return -1;
  endfunction

  function automatic void set_touch(logic [47:0] mac);
    for (int w = 0; w < `CRS_WAYS; w++)
      if (set_way_used[w] && set_way_key[w] == mac) set_way_stamp[w] = ticks;
    foreach (set_stash_key[s]) if (set_stash_key[s] == mac) set_stash_stamp[s] = ticks;
  endfunction

  task automatic next_tick();
    longint now;
    now = ticks;
    while (ticks == now || tick_count != tick_period / 2) @(negedge clk);
  endtask

  task automatic aged_round(logic [47:0] macs[$], int gap);
    logic [15:0] seqs[$];
    int racer;
    foreach (macs[i]) seqs.push_back(16'($urandom));
    for (int w = 0; w < `CRS_WAYS; w++) set_way_used[w] = 0;
    set_stash_key.delete();
    set_stash_stamp.delete();

    // Ways and stash filled one key per tick
    for (int k = 0; k < 12; k++) begin
      next_tick();
      frame(k % 2, macs[k], seqs[k], ALL_DIRS, 1, HIST_AT + 3);
      set_place(macs[k], -1);
      drain();
    end

    // Two new keys commit in one tick within the bypass window
    next_tick();
    test_op(0, macs[12], seqs[12], ALL_DIRS, HIST_AT + 3);
    test_op(1, macs[13], seqs[13], ALL_DIRS, 2);
    end_op(0, macs[12], seqs[12], 1, 2);
    end_op(1, macs[13], seqs[13], 1, gap);
    set_place(macs[12], -1);
    set_place(macs[13], set_way_of(macs[12]));
    drain();

    // The second racer is renewed so that no two live entries share an age
    next_tick();
    seqs[13] = seqs[13] + 16'd1;
    frame(1, macs[13], seqs[13], ALL_DIRS, 1, HIST_AT + 3);
    set_touch(macs[13]);
    drain();

    // Later keys push every older entry through the stash
    for (int k = 14; k < macs.size(); k++) begin
      next_tick();
      frame(k % 2, macs[k], seqs[k], ALL_DIRS, 1, HIST_AT + 3);
      set_place(macs[k], -1);
      drain();
    end

    for (int k = 0; k < macs.size(); k++)
      expect_dup((k + 1) % 2, macs[k], seqs[k], DIR_FWD,
                 model_table.exists(macs[k]) ? DIR_FWD : 3'b000, 1'b0);
    if (seen_stash_ovf != set_overflows)
      fail($sformatf("%0d stash overflows, %0d expected", seen_stash_ovf, set_overflows));
  endtask

  task automatic test_set_race_aged();
    logic [47:0] macs[$];
    tick_period = 40;
    set_overflows = 0;
    for (int round = 0; round < 8; round++) begin
      crs_table_hash_pkg::colliding_macs(random_mac(), use_small ? SMALL_ROW_W : 8, 24, macs);
      aged_round(macs, 2 + 2 * (round % 3));
      rst_cycle();
    end
  endtask

  // SET RACE WITH A REFRESHED WAY
  // The stash is filled with entries younger than every way entry. The oldest way entry is then
  // refreshed by a header test while a new key commits two cycles behind it, so the refresh is
  // still being written when the new key picks its victim. The refreshed entry is the youngest
  // of the set by then, so the next oldest way entry must go to the stash. Which entries the
  // stash overflows drop afterwards depends on that choice, and the probes check each one.
  task automatic touch_round(logic [47:0] macs[$]);
    logic [15:0] seqs[$];
    int oldest;
    foreach (macs[i]) seqs.push_back(16'($urandom));
    for (int w = 0; w < `CRS_WAYS; w++) set_way_used[w] = 0;
    set_stash_key.delete();
    set_stash_stamp.delete();

    // Ways and stash filled one key per tick
    for (int k = 0; k < `CRS_WAYS + STASH; k++) begin
      next_tick();
      frame(k % 2, macs[k], seqs[k], ALL_DIRS, 1, HIST_AT + 3);
      set_place(macs[k], -1);
      drain();
    end

    // Stash entries refreshed one per tick, so they are younger than the ways
    foreach (set_stash_key[s]) begin
      next_tick();
      for (int k = 0; k < macs.size(); k++) begin
        if (macs[k] == set_stash_key[s]) begin
          frame(k % 2, macs[k], seqs[k] - 16'd1, ALL_DIRS, 1, HIST_AT + 3);
          set_touch(macs[k]);
        end
      end
      drain();
    end

    // Oldest way entry refreshed while a new key commits within the bypass window
    oldest = 0;
    for (int w = 1; w < `CRS_WAYS; w++)
      if (set_way_stamp[w] < set_way_stamp[oldest]) oldest = w;
    next_tick();
    for (int k = 0; k < macs.size(); k++) begin
      if (macs[k] == set_way_key[oldest]) begin
        test_op(0, macs[12], seqs[12], ALL_DIRS, HIST_AT + 3);
        test_op(1, macs[k], seqs[k] - 16'd2, ALL_DIRS, 2);
        end_op(0, macs[12], seqs[12], 1, 2);
        end_op(1, macs[k], seqs[k] - 16'd2, 1, 2);
        set_touch(macs[k]);
        set_place(macs[12], -1);
      end
    end
    drain();

    // The new key is renewed so that no two live entries share an age
    next_tick();
    seqs[12] = seqs[12] + 16'd1;
    frame(1, macs[12], seqs[12], ALL_DIRS, 1, HIST_AT + 3);
    set_touch(macs[12]);
    drain();

    // Later keys overflow the stash
    for (int k = 13; k < macs.size(); k++) begin
      next_tick();
      frame(k % 2, macs[k], seqs[k], ALL_DIRS, 1, HIST_AT + 3);
      set_place(macs[k], -1);
      drain();
    end

    for (int k = 0; k < macs.size(); k++)
      expect_dup((k + 1) % 2, macs[k], seqs[k], DIR_FWD,
                 model_table.exists(macs[k]) ? DIR_FWD : 3'b000, 1'b0);
    if (seen_stash_ovf != set_overflows)
      fail($sformatf("%0d stash overflows, %0d expected", seen_stash_ovf, set_overflows));
  endtask

  task automatic test_set_race_touch();
    logic [47:0] macs[$];
    tick_period = 40;
    set_overflows = 0;
    for (int round = 0; round < 6; round++) begin
      crs_table_hash_pkg::colliding_macs(random_mac(), use_small ? SMALL_ROW_W : 8, 16, macs);
      touch_round(macs);
      rst_cycle();
    end
  endtask

  // STASH VICTIM ACROSS TWO SETS
  // Set X is filled late and young, set Y early and old, and X's oldest ways reach the stash
  // before Y's. The stash then holds X entries that entered first but were updated last, so a full
  // stash must overwrite Y's entries, oldest update first, and keep X's. Every way entry stays
  // younger than the stash entries of its set, so relocation moves nothing and the same
  // prediction holds with relocation slots.
  logic [47:0] two_way_key  [2][`CRS_WAYS];
  longint      two_way_stamp[2][`CRS_WAYS];
  bit          two_way_used [2][`CRS_WAYS];

  function automatic void two_place(int set, logic [47:0] mac);
    int way;
    int oldest;
    way = -1;
    for (int w = 0; w < `CRS_WAYS; w++) if (!two_way_used[set][w] && way < 0) way = w;
    if (way < 0) begin
      for (int w = 0; w < `CRS_WAYS; w++)
        if (way < 0 || two_way_stamp[set][w] < two_way_stamp[set][way]) way = w;
      if (set_stash_key.size() == STASH) begin
        oldest = 0;
        foreach (set_stash_stamp[s]) if (set_stash_stamp[s] < set_stash_stamp[oldest]) oldest = s;
        model_table.delete(set_stash_key[oldest]);
        set_stash_key.delete(oldest);
        set_stash_stamp.delete(oldest);
        set_overflows++;
      end
      set_stash_key.push_back(two_way_key[set][way]);
      set_stash_stamp.push_back(two_way_stamp[set][way]);
    end
    two_way_used[set][way]  = 1;
    two_way_key[set][way]   = mac;
    two_way_stamp[set][way] = ticks;
  endfunction

  task automatic two_insert(int set, logic [47:0] mac, logic [15:0] seq, int port);
    next_tick();
    frame(port, mac, seq, ALL_DIRS, 1, HIST_AT + 3);
    two_place(set, mac);
    drain();
  endtask

  task automatic victim_round();
    localparam int X = 0;
    localparam int Y = 1;
    logic [47:0] xs[$];
    logic [47:0] ys[$];
    logic [15:0] seqs[logic [47:0]];
    logic [47:0] y_base;
    int half;
    int row_bits;
    bit apart;
    half = `CRS_WAYS;
    row_bits = use_small ? SMALL_ROW_W : 8;
    crs_table_hash_pkg::colliding_macs(random_mac(), row_bits, 2 * half + 4, xs);

    // Y shares no candidate slot with X
    do begin
      y_base = random_mac();
      apart  = 1;
      for (int w = 0; w < `CRS_WAYS; w++)
        if (crs_table_hash_pkg::table_row(y_base, w, row_bits) ==
            crs_table_hash_pkg::table_row(xs[0], w, row_bits))
          apart = 0;
    end while (!apart);
    crs_table_hash_pkg::colliding_macs(y_base, row_bits, 2 * half, ys);
    foreach (xs[i]) seqs[xs[i]] = 16'($urandom);
    foreach (ys[i]) seqs[ys[i]] = 16'($urandom);
    for (int s = 0; s < 2; s++) for (int w = 0; w < `CRS_WAYS; w++) two_way_used[s][w] = 0;
    set_stash_key.delete();
    set_stash_stamp.delete();

    // Y's ways first, then X's ways and X's first half of the stash
    for (int k = 0; k < half; k++) two_insert(Y, ys[k], seqs[ys[k]], k % 2);
    for (int k = 0; k < 2 * half; k++) two_insert(X, xs[k], seqs[xs[k]], k % 2);

    // Y's ways go to the stash last, with the oldest updates of all
    for (int k = half; k < 2 * half; k++) two_insert(Y, ys[k], seqs[ys[k]], k % 2);
    if (int'(stash_fill) != STASH)
      fail($sformatf("stash holds %0d entries after two sets filled it", stash_fill));
    if (seen_stash_ovf != set_overflows) fail("the stash overflowed before it was full");

    // The next X key overwrites Y's oldest entry, not the X entry that entered first
    two_insert(X, xs[2*half], seqs[xs[2*half]], 0);
    if (model_table.exists(ys[0]) || !model_table.exists(xs[0]))
      fail("the victim model does not pick the oldest update");
    expect_dup(1, ys[0], seqs[ys[0]], DIR_FWD, 3'b000, 1'b0);
    expect_dup(1, xs[0], seqs[xs[0]], DIR_FWD, DIR_FWD, 1'b0);

    // Three more X keys take Y's remaining entries in update order
    for (int k = 2 * half + 1; k < xs.size(); k++) two_insert(X, xs[k], seqs[xs[k]], k % 2);

    foreach (xs[k]) expect_dup(k % 2, xs[k], seqs[xs[k]], DIR_FWD,
                               model_table.exists(xs[k]) ? DIR_FWD : 3'b000, 1'b0);
    foreach (ys[k]) expect_dup(k % 2, ys[k], seqs[ys[k]], DIR_FWD,
                               model_table.exists(ys[k]) ? DIR_FWD : 3'b000, 1'b0);
    if (seen_stash_ovf != set_overflows)
      fail($sformatf("%0d stash overflows, %0d expected", seen_stash_ovf, set_overflows));
  endtask

  task automatic test_stash_victim();
    tick_period = 40;
    set_overflows = 0;
    for (int round = 0; round < 6; round++) begin
      victim_round();
      if (failed) return;
      rst_cycle();
    end
  endtask
