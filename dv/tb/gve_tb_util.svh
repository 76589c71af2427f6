// Test log, cycle count and random numbers

localparam int CLOCK_PERIOD = 10;
localparam int CTU_SIZE = 32;

// Return the number of clock edges so far
function automatic int unsigned gve_tb_cycle();
  return int'($time / CLOCK_PERIOD);
endfunction

class gve_tb_log;
  static int unsigned errors = 0;
  static string first_error = "";
  static string test_name = "none";
  static string cycles_line = "cycles/CTU: none (no job completed)";
  static bit finished = 0;
  static string stop_reason = "";
  static string figure_lines[$];

  static function void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 40) $display("[%0d] ERROR %s", gve_tb_cycle(), message);
  endfunction

  static function void info(string message);
    $display("[%0d] %s", gve_tb_cycle(), message);
  endfunction

  // Keep a measured figure and its verdict for the end of the run. A miss
  // does not fail the test, because the known-issues list judges each figure
  // by its name (test.figure).
  static function void figure(string name, bit met, string text);
    // Hold the words in strings, because a ternary of two literals pads the
    // shorter one on the left with null bytes, which print as spaces
    string verdict = met ? "MET" : "MISS";
    string outcome = met ? "met" : "missed";
    figure_lines.push_back($sformatf("%s %s.%s: %s", verdict, test_name, name, text));
    info($sformatf("figure %s.%s %s: %s", test_name, name, outcome, text));
  endfunction

  // Print the figures and the result line, and stop
  static function void finish();
    if (finished) return;
    finished = 1;
    $display("%s", cycles_line);
    foreach (figure_lines[i]) $display("%s", figure_lines[i]);
    if (errors == 0) $display("PASS %s", test_name);
    else if (stop_reason != "" && stop_reason != first_error)
      $display(
          "FAIL %s: %s (%0d errors, stopped by: %s)", test_name, first_error, errors, stop_reason
      );
    else $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
    $finish;
  endfunction

  static function void fatal(string message);
    error(message);
    stop_reason = message;
    finish();
  endfunction
endclass

// Write a count with thousands separators (5,200)
function automatic string gve_tb_count(int unsigned value);
  string digits = $sformatf("%0d", value);
  string text = "";
  for (int i = 0; i < digits.len(); i++) begin
    if (i > 0 && (digits.len() - i) % 3 == 0) text = {text, ","};
    text = {text, digits.substr(i, i)};
  end
  return text;
endfunction

// Xorshift generator, one per component so that every stream of draws
// depends only on the seed and not on process scheduling
class gve_tb_rng;
  local longint unsigned state;

  function new(int unsigned seed);
    state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : next() % limit;
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + below(high - low + 1);
  endfunction

  function bit percent(int unsigned chance);
    return below(100) < chance;
  endfunction
endclass
