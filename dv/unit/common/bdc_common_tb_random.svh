// xorshift32, so a seed gives the same stimulus in every simulator
function automatic logic [31:0] tb_random(ref logic [31:0] state);
  state = state ^ (state << 13);
  state = state ^ (state >> 17);
  state = state ^ (state << 5);
  return state;
endfunction

function automatic logic [31:0] tb_seed(input int unsigned seed_value, input int unsigned stream);
  logic [31:0] mixed;
  mixed = 32'h9e37_79b9 * (seed_value + 1) ^ (32'h85eb_ca6b * (stream + 1));
  if (mixed == '0) mixed = 32'h1;
  return mixed;
endfunction
