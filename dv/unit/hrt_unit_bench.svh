// RANDOM NUMBERS
// A fixed xorshift, so a run depends only on +seed and not on the simulator
int unsigned rng_state = 32'h2545_f491;

function automatic int unsigned rand32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

function automatic longint rand_range(longint low, longint high);
  longint unsigned wide = {rand32(), rand32()};
  return low + longint'(wide % longint'(high - low + 1));
endfunction

function automatic void seed_random();
  int unsigned seed = 1;
  void'($value$plusargs("seed=%d", seed));
  rng_state ^= seed * 32'h9e37_79b9;
endfunction

// CASE BOOKKEEPING
string case_name;
int    case_errors;
int    case_checks;
int    total_failed = 0;

task automatic start_case(string name);
  case_name   = name;
  case_errors = 0;
  case_checks = 0;
endtask

task automatic fail(string text);
  if (case_errors < 10) $display("  %s: %s (time %0t)", case_name, text, $time);
  case_errors++;
endtask

task automatic check(string what, longint got, longint want);
  case_checks++;
  if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
endtask

task automatic end_case(int min_checks = 1);
  if (case_checks < min_checks) begin
    fail($sformatf("only %0d checks ran, expected at least %0d", case_checks, min_checks));
  end
  if (case_errors == 0) begin
    $display("RESULT %s PASS %0d checks", case_name, case_checks);
  end else begin
    $display("RESULT %s FAIL %0d mismatches in %0d checks", case_name, case_errors, case_checks);
    total_failed++;
  end
endtask
