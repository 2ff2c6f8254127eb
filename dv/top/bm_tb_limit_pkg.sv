// Response-time limit of the running top-level test, read by its watchdog and checkers
package bm_tb_limit_pkg;
  int unsigned progress_limit = 20_000;
endpackage
