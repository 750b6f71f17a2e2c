package sea_tb_report_pkg;

  // one error count for every checker of the top-level testbench
  class sea_tb_report;
    static longint unsigned cycle;
    static int unsigned errors;
    static int unsigned warnings;
    static longint unsigned checks;
    static int unsigned max_errors = 20;
    static int unsigned verbosity = 0;
    static string test_name = "none";

    static function void error(string source, string message);
      errors++;
      $display("ERROR   cycle %0d [%s] %s", cycle, source, message);
      if (errors == max_errors) begin
        $display("ERROR   cycle %0d [report] %0d errors, stopping", cycle, errors);
        summary();
        $finish;
      end
    endfunction

    // an error after which the test cannot continue, such as a hang
    static function void fatal(string source, string message);
      errors++;
      $display("ERROR   cycle %0d [%s] %s", cycle, source, message);
      summary();
      $finish;
    endfunction

    static function void warning(string source, string message);
      warnings++;
      $display("WARNING cycle %0d [%s] %s", cycle, source, message);
    endfunction

    static function void info(string source, string message, int unsigned level = 0);
      if (level <= verbosity) begin
        $display("INFO    cycle %0d [%s] %s", cycle, source, message);
      end
    endfunction

    // counts a check that was evaluated, reports it if it failed
    static function bit check(bit condition, string source, string message);
      checks++;
      if (!condition) begin
        error(source, message);
      end
      return condition;
    endfunction

    static function void passed_check();
      checks++;
    endfunction

    static function bit passed();
      return errors == 0;
    endfunction

    static bit summary_done;

    static function void summary();
      if (summary_done) begin
        return;
      end
      summary_done = 1'b1;
      $display("summary: test %s, %0d cycles, %0d checks, %0d errors, %0d warnings", test_name,
               cycle, checks, errors, warnings);
      if (errors == 0 && checks != 0) begin
        $display("TEST PASSED: %s", test_name);
      end else if (errors == 0) begin
        $display("TEST FAILED: %s (no check was evaluated)", test_name);
      end else begin
        $display("TEST FAILED: %s", test_name);
      end
    endfunction
  endclass

endpackage
