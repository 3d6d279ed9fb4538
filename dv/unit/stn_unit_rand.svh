// Seeded xorshift streams of the unit testbenches, one state word per stream in
// the including module's array rng, so the stimulus is the same on every simulator.

function automatic int unsigned rnd(int stream);
    logic [63:0] s;
    s = rng[stream];
    s = s ^ (s >> 12);
    s = s ^ (s << 25);
    s = s ^ (s >> 27);
    rng[stream] = s;
    return 32'((s * 64'h2545F4914F6CDD1D) >> 32);
endfunction

function automatic int pick(int stream, int lo, int hi);
    return lo + int'(rnd(stream) % (hi - lo + 1));
endfunction
