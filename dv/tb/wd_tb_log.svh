// ============================================================================
// wd_tb_log.svh  Error counting and test verdict
// ============================================================================

class wd_tb_log;

  int    errors;
  string first_error;
  int    max_printed = 20;
  longint cycle;

  function void error(string source, string message);
    if (errors == 0) first_error = $sformatf("%s: %s", source, message);
    if (errors < max_printed) $display("[%0d] ERROR %s: %s", cycle, source, message);
    errors++;
  endfunction

  function void info(string source, string message);
    $display("[%0d] %s: %s", cycle, source, message);
  endfunction

endclass
