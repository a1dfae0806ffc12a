// =============================================================================
// tb_util.svh : log, cycle count and random numbers
// =============================================================================

// =============================================================================
// Log and cycle count
// =============================================================================

class tb_log;
  static longint unsigned cycle;
  static longint unsigned progress;
  static longint unsigned refreshes;
  static int unsigned     errors;
  static int unsigned     max_print  = 40;

  static function void error(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR  %0d: %s", cycle, msg);
    if (errors == max_print) $display("ERROR  further errors are counted only");
  endfunction

  static function void info(string msg);
    $display("INFO   %0d: %s", cycle, msg);
  endfunction

  static function void note_progress();
    progress = cycle;
  endfunction
endclass

// =============================================================================
// Random numbers
// =============================================================================

// xorshift64*, one stream per user so that a change in one master does not
// shift the numbers seen by another
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'd1;
    repeat (4) void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned n);
    bit [63:0] value;
    if (n == 0) return 0;
    value = next();
    return int'(value[63:32] % n);
  endfunction

  function int range(int lo, int hi);
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit chance(int pct);
    return int'(below(100)) < pct;
  endfunction

  function bit [255:0] bits256();
    bit [255:0] value;
    for (int k = 0; k < 4; k++) value[64*k+:64] = next();
    return value;
  endfunction

  function bit [511:0] bits512();
    return {bits256(), bits256()};
  endfunction
endclass
