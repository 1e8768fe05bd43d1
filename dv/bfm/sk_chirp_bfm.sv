`include "sk_tb_defs.svh"
// Chirp timing source. It runs on its own time base in simulation time, never on the block's
// clock. The clock grid is known only to keep edges off the rising clock edges: an edge that
// would fall on one is moved one time unit later, unless on_clock_edge is set.
module sk_chirp_bfm #(
    parameter realtime CLOCK_PERIOD = 10.0,
    parameter realtime CLOCK_RISE   = 5.0
) (
    output logic chirp_ramp
);

  int unsigned rises_driven;
  int unsigned falls_driven;
  realtime     edge_time    [$];
  bit          edge_level   [$];
  bit          on_clock_edge;
  bit          running;
  int unsigned generation;
  int unsigned rng_state;

  initial begin
    chirp_ramp    = 1'b0;
    rises_driven  = 0;
    falls_driven  = 0;
    on_clock_edge = 1'b0;
    running       = 1'b0;
    generation    = 0;
    rng_state     = 32'h1;
  end

  // xorshift, so a seed gives the same chirps in every simulator
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // uniform in [-jitter, +jitter], on a grid of 1/1024 of it
  function automatic realtime jitter_of(input realtime jitter);
    if (jitter <= 0.0) return 0.0;
    return jitter * ((real'(next_random() % 2049) - 1024.0) / 1024.0);
  endfunction

  function automatic bit on_rise(input realtime t);
    realtime phase;
    phase = t - CLOCK_RISE;
    phase = phase - CLOCK_PERIOD * $floor(phase / CLOCK_PERIOD);
    return phase < 0.5 || phase > CLOCK_PERIOD - 0.5;
  endfunction

  task automatic drive(input bit v, input int unsigned mine);
    if (!on_clock_edge && on_rise($realtime)) #1;
    if (generation == mine && chirp_ramp !== v) begin
      chirp_ramp = v;
      edge_time.push_back($realtime);
      edge_level.push_back(v);
      if (v) rises_driven++;
      else falls_driven++;
    end
  endtask

  // stuck level from now, ending any background chirps
  task automatic set_level(input bit v);
    generation++;
    running = 1'b0;
    drive(v, generation);
  endtask

  // background chirps: a ramp, then a gap, repeated until stop; each length is drawn within
  // its jitter and is at least one time unit
  task automatic start(input realtime ramp, input realtime gap, input realtime jitter,
                       input int unsigned seed);
    int unsigned mine;
    generation++;
    mine      = generation;
    rng_state = (seed == 0) ? 32'h1 : seed;
    running   = 1'b1;
    fork
      begin
        realtime length;
        while (generation == mine) begin
          drive(1'b1, mine);
          length = ramp + jitter_of(jitter);
          #(length < 1.0 ? 1.0 : length);
          if (generation != mine) break;
          drive(1'b0, mine);
          length = gap + jitter_of(jitter);
          #(length < 1.0 ? 1.0 : length);
        end
      end
    join_none
  endtask

  task automatic stop(input bit v);
    set_level(v);
  endtask

  // one pulse from a low level, returning after its fall
  task automatic pulse(input realtime width);
    if (chirp_ramp !== 1'b0) `SK_ERR(("chirp bfm: pulse asked with the input high"));
    generation++;
    running = 1'b0;
    drive(1'b1, generation);
    #(width);
    drive(1'b0, generation);
  endtask

endmodule
