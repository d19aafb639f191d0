// Seeded xorshift draws of the unit testbenches

function automatic int unsigned draw();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 17);
  rng_state = rng_state ^ (rng_state << 5);
  return rng_state;
endfunction

function automatic int below(input int limit);
  return int'(draw() % int'(limit));
endfunction

function automatic int between(input int low, input int high);
  return low + below(high - low + 1);
endfunction
