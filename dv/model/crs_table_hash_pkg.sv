package crs_table_hash_pkg;

  localparam int WAYS = 4;
  localparam int MAC_W = 48;
  localparam int ROUNDS = 4;
  localparam bit [63:0] ROUND_STEP = 64'h9E3779B97F4A7C15;
  localparam bit [3:0] SBOX[16] = '{
      4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD, 4'h3, 4'hE, 4'hF, 4'h8, 4'h4, 4'h7, 4'h1, 4'h2
  };

  // MIX
  function automatic bit [47:0] round_key(int round);
    bit [63:0] key;
    key = ROUND_STEP * 64'(round + 1);
    return key[47:0];
  endfunction

  function automatic bit [47:0] rotl(bit [47:0] x, int k);
    return (x << k) | (x >> (MAC_W - k));
  endfunction

  function automatic bit [47:0] spread(bit [47:0] x);
    return x ^ rotl(x, 7) ^ rotl(x, 22);
  endfunction

  function automatic bit [47:0] substitute(bit [47:0] x, bit inverse);
    bit [47:0] y;
    for (int n = 0; n < MAC_W / 4; n++) begin
      if (!inverse) y[4*n+:4] = SBOX[x[4*n+:4]];
      else foreach (SBOX[v]) if (SBOX[v] == x[4*n+:4]) y[4*n+:4] = 4'(v);
    end
    return y;
  endfunction

  function automatic bit [47:0] mix(bit [47:0] mac);
    bit [47:0] x;
    x = mac;
    for (int r = 0; r < ROUNDS; r++) x = spread(substitute(x ^ round_key(r), 0));
    return x;
  endfunction

  // The spread step taken 16 times is the identity, because in the ring of 48-bit rotations
  // its square taken four times is 1 + rotl 112 + rotl 352, and both rotations are rotl 16.
  // Fifteen spread steps therefore undo one.
  function automatic bit [47:0] unmix(bit [47:0] x);
    for (int r = ROUNDS - 1; r >= 0; r--) begin
      for (int k = 0; k < 15; k++) x = spread(x);
      x = substitute(x, 1) ^ round_key(r);
    end
    return x;
  endfunction

  function automatic int table_row(bit [47:0] mac, int way, int row_bits);
    bit [47:0] x;
    x = mix(mac);
    return int'(x[8*way+:8]) & ((1 << row_bits) - 1);
  endfunction

  // COLLIDING MACS
  // MACs whose mix differs from the base's only outside the row bits share every row with it.
  // They come from the base's mix with the free bits counted up and the mix run backwards, and
  // multicast results are skipped. The base itself comes first.
  function automatic void colliding_macs(bit [47:0] base, int row_bits, int count,
                                         output bit [47:0] macs[$]);
    bit [47:0] fixed;
    bit [47:0] target;
    bit [47:0] mac;
    int free_bits[$];
    fixed = 0;
    for (int w = 0; w < WAYS; w++) fixed |= 48'((1 << row_bits) - 1) << (8 * w);
    for (int b = 0; b < MAC_W; b++) if (!fixed[b]) free_bits.push_back(b);
    macs.delete();
    macs.push_back(base);
    for (longint k = 1; macs.size() < count && k < (longint'(1) << free_bits.size()); k++) begin
      target = mix(base);
      foreach (free_bits[i]) if (k[i]) target[free_bits[i]] = ~target[free_bits[i]];
      mac = unmix(target);
      if (!mac[40]) macs.push_back(mac);
    end
  endfunction

  // SOURCE POPULATIONS
  // The populations of the placement study, each in its insert order. The ring one is the ring
  // bench's own: 64 nodes, then the eleven proxies of each node in turn.
  localparam int POPULATION_SIZE = 768;
  localparam bit [47:0] RING_NODE_BASE = 48'h02_4E_00_00_00_00;
  localparam bit [47:0] RING_PROXY_BASE = 48'h02_60_00_00_00_00;
  localparam bit [47:0] GRID_BASE = 48'h02_70_00_00_00_00;
  localparam bit [47:0] GRID_NODE_BASE = 48'h02_72_00_00_00_00;
  localparam bit [47:0] SEQUENTIAL_BASE = 48'h02_74_00_00_00_00;
  localparam bit [47:0] STRIDE_BASE = 48'h02_76_00_00_00_00;
  localparam bit [47:0] MULTICAST_BIT = 48'h01_00_00_00_00_00;

  // Unicast MACs from a splitmix64 stream, without repeats
  function automatic void random_macs(longint unsigned seed, int count, output bit [47:0] macs[$]);
    longint unsigned state;
    longint unsigned x;
    bit [47:0] mac;
    bit seen[bit [47:0]];
    macs.delete();
    state = seed;
    while (macs.size() < count) begin
      state += 64'h9E3779B97F4A7C15;
      x = (state ^ (state >> 30)) * 64'hBF58476D1CE4E5B9;
      x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
      x = x ^ (x >> 31);
      mac = x[47:0] & ~MULTICAST_BIT;
      if (seen.exists(mac)) continue;
      seen[mac] = 1;
      macs.push_back(mac);
    end
  endfunction

  // Returns 0 for a kind that does not exist
  function automatic bit population(string kind, longint unsigned seed, output bit [47:0] macs[$]);
    macs.delete();
    case (kind)
      "ring_768": begin
        for (int n = 0; n < 64; n++) macs.push_back(RING_NODE_BASE + 48'(n + 1));
        for (int i = 0; i < 11; i++)
          for (int n = 0; n < 64; n++) macs.push_back(RING_PROXY_BASE | 48'(n) << 8 | 48'(i));
      end
      "grid_blocks":
        for (int block = 0; block < 12; block++)
          for (int i = 0; i < 64; i++) macs.push_back(GRID_BASE | 48'(block) << 16 | 48'(i));
      "grid_nodes":
        for (int n = 0; n < 64; n++)
          for (int i = 0; i < 12; i++) macs.push_back(GRID_NODE_BASE | 48'(n) << 8 | 48'(i));
      "sequential":
        for (int i = 0; i < POPULATION_SIZE; i++) macs.push_back(SEQUENTIAL_BASE + 48'(i));
      "stride_2", "stride_16", "stride_256": begin
        int step;
        step = kind == "stride_2" ? 2 : kind == "stride_16" ? 16 : 256;
        for (int i = 0; i < POPULATION_SIZE; i++) macs.push_back(STRIDE_BASE + 48'(step * i));
      end
      "random": random_macs(seed, POPULATION_SIZE, macs);
      default: return 0;
    endcase
    return 1;
  endfunction

endpackage
