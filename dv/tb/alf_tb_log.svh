// Pass and fail bookkeeping

class alf_log;
  static int passed;
  static int failed;
  static int messages;

  static function void note(string text);
    $display("[%0d] %s", now_cycle, text);
  endfunction

  static function void pass(string text);
    passed++;
    if (text != "") $display("[%0d] pass: %s", now_cycle, text);
  endfunction

  static function void fail(string text);
    failed++;
    messages++;
    if (messages <= 200) $display("[%0d] FAIL: %s", now_cycle, text);
  endfunction

  // Called from assertion action blocks
  static function void fail_now(string text);
    fail({"assertion: ", text});
  endfunction

  static function void check(bit ok, string text);
    if (ok) pass(text);
    else fail(text);
  endfunction

  static function void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass
