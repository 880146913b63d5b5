package crs_rng_pkg;

  // Xorshift32 stream of one port model or responder. Models that act on every cycle, or at
  // cycles the design picks, draw from one of these and never from $urandom, so that the
  // test's own stream gives the same scenario whatever the design's timing.
  class crs_rng;
    int unsigned state;

    function new(int unsigned start);
      state = start == 0 ? 32'd1 : start;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // Value in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction
  endclass

  // Start state of one stream under the test's seed
  function automatic int unsigned stream_start(int seed, int stream);
    return 32'(seed) * 32'h9E37_79B9 + 32'(stream) * 32'h85EB_CA6B + 32'h2545_F491;
  endfunction

  // Stream under the seed of +seed, for a handle set where it is declared. A declaration
  // runs ahead of every process, so a clock edge at time zero finds the stream in place.
  function automatic crs_rng seeded_stream(int stream);
    int seed;
    crs_rng rng;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(stream_start(seed, stream));
    return rng;
  endfunction

endpackage
