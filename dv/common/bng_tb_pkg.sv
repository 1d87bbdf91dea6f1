// ============================================================================
// bng_tb_pkg.sv : seeded random source for the testbenches
// ============================================================================

package bng_tb_pkg;

  // ==========================================================================
  // Random source
  // ==========================================================================

  // Draws come from a splitmix64 sequence rather than $urandom, so a seed
  // gives the same stimulus on every simulator and in every release.
  // verilator lint_off DECLFILENAME
  class bng_rng;

    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    // Uniform in [low, high]
    function int range(int low, int high);
      longint unsigned span = longint'(high) - longint'(low) + 1;
      if (high < low) $fatal(1, "bng_rng: empty range %0d..%0d", low, high);
      return low + int'(next64() % span);
    endfunction

    // True with probability percent / 100
    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    // Uniform in [low, high)
    function real uniform(real low, real high);
      longint unsigned word = next64();
      real unit = real'(word >> 11) / 9007199254740992.0;
      return low + (high - low) * unit;
    endfunction

    // Pick one entry of a list
    function int pick(int values[$]);
      return values[range(0, values.size()-1)];
    endfunction

    // Fisher-Yates shuffle of 0 .. count-1
    function void permutation(int count, ref int order[$]);
      order.delete();
      for (int i = 0; i < count; i++) order.push_back(i);
      for (int i = count - 1; i > 0; i--) begin
        int j = range(0, i);
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    endfunction

  endclass
  // verilator lint_on DECLFILENAME

  // ==========================================================================
  // Plusargs
  // ==========================================================================

  // Decimal, or hexadecimal after 0x
  function automatic int plusarg_int(string name, int fallback);
    string text;
    int value;
    if (!$value$plusargs({name, "=%s"}, text)) return fallback;
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      if ($sscanf(text.substr(2, text.len() - 1), "%h", value) == 1) return value;
    end else if ($sscanf(text, "%d", value) == 1) begin
      return value;
    end
    $fatal(1, "plusarg +%s=%s is not a number", name, text);
  endfunction

  function automatic real plusarg_real(string name, real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  function automatic string plusarg_string(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction

endpackage
