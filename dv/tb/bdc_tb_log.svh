// the counts and messages live in an object, whose methods are called
// rather than copied into every caller when the testbench is compiled
class bdc_tb_log;
  int unsigned failure_count;
  int unsigned check_count;

  function void record_failure(string message);
    /* verilator no_inline_task */
    failure_count++;
    if (failure_count <= 60) $display("FAIL bdc_tb at %0.1f ns: %s", $realtime, message);
  endfunction

  function void record_check(bit condition, string message);
    /* verilator no_inline_task */
    check_count++;
    if (!condition) record_failure(message);
  endfunction
endclass
