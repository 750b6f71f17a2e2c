// xorshift generator per object, so streams do not depend on process order
class sea_host_random;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) begin
      state = 64'h2545_f491_4f6c_dd1d;
    end
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // uniform in 0 .. limit-1
  function int unsigned below(int unsigned limit);
    if (limit == 0) begin
      return 0;
    end
    return int'((next() >> 16) % limit);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + below(high - low + 1);
  endfunction

  function bit percent(int unsigned chance);
    return below(100) < chance;
  endfunction

  function bit [511:0] line_data();
    bit [511:0] value;
    for (int word = 0; word < 8; word++) begin
      value[word*64+:64] = next();
    end
    return value;
  endfunction

endclass
