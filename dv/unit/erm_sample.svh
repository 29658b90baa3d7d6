// Sampling of the exhaustive sweeps, included in the unit testbenches

// A sweep point is run when a hash of the sample seed and its coordinates
// falls below the kept share (+sample, per mille, 1000 by default). The hash
// takes no draw from the testbench's random streams, so the full sweep runs
// exactly as it did before sampling was added.
int unsigned sample_permille = 1000;
int unsigned sample_seed = 1;
int unsigned sample_errors = 0;

task automatic sample_setup();
  if (!$value$plusargs("sample=%d", sample_permille)) sample_permille = 1000;
  if (!$value$plusargs("sample_seed=%d", sample_seed)) sample_seed = 1;
  if (sample_permille == 0 || sample_permille > 1000) begin
    $display("ERROR +sample=%0d, the kept share is 1 to 1000 per mille", sample_permille);
    sample_errors++;
  end
  if (sample_permille < 1000)
    $display("sweeps sampled: %0d per mille, sample seed %0d", sample_permille, sample_seed);
endtask

function automatic int unsigned sample_hash(input int unsigned a, input int unsigned b,
                                            input int unsigned c);
  int unsigned h;
  h = sample_seed * 32'h9E37_79B1;
  h = (h ^ a) * 32'h85EB_CA6B;
  h = h ^ (h >> 13);
  h = (h ^ b) * 32'hC2B2_AE35;
  h = h ^ (h >> 16);
  h = (h ^ c) * 32'h27D4_EB2F;
  h = h ^ (h >> 15);
  return h;
endfunction

function automatic bit sample_keep(input int unsigned a, input int unsigned b,
                                   input int unsigned c);
  if (sample_permille >= 1000) return 1'b1;
  return (sample_hash(a, b, c) % 1000) < sample_permille;
endfunction

// One fixed point of each group, so that a sampled sweep still reaches every
// register
function automatic int unsigned sample_pick(input int unsigned group, input int unsigned salt,
                                            input int unsigned count);
  if (count == 0) return 0;
  return sample_hash(group, salt, 32'hA5A5_0F0F) % count;
endfunction
