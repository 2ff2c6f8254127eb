// Pass and fail counts per check group for the unit testbenches
package bm_check_log_pkg;

  class check_log;
    string names[];
    int unsigned checks[];
    int unsigned errors[];

    // The testbench names every group after construction
    function new(int unsigned groups);
      names  = new[groups];
      checks = new[groups];
      errors = new[groups];
    endfunction

    function void check(int unsigned group, bit ok, string message);
      checks[group]++;
      if (!ok) begin
        errors[group]++;
        if (errors[group] <= 10) $error("[%s] %s", names[group], message);
      end
    endfunction

    function int unsigned total_errors();
      int unsigned sum = 0;
      foreach (errors[i]) sum += errors[i];
      return sum;
    endfunction

    function void report();
      foreach (names[i]) begin
        if (checks[i] == 0) begin
          $error("FAIL %s: no checks ran", names[i]);
          $display("FAIL %s: no checks ran", names[i]);
        end else if (errors[i] == 0) begin
          $display("PASS %s (%0d checks)", names[i], checks[i]);
        end else begin
          $display("FAIL %s (%0d of %0d checks failed)", names[i], errors[i], checks[i]);
        end
      end
    endfunction
  endclass

endpackage
