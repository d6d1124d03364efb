`timescale 1ns / 1ps

package jmm_frer_tb_pkg;

  // CLOCK
  localparam real CLOCK_PERIOD_NS = 2.56;
  localparam real FIRST_EDGE_NS = 1.28;

  // Index of the last rising edge at or before now. Taken from the time so
  // that every thread woken by one edge reads the same value.
  function automatic longint cycle_now();
    return longint'($floor(($realtime - FIRST_EDGE_NS) / CLOCK_PERIOD_NS + 0.001));
  endfunction

  // Every failure is printed as a result line and the test goes on, so the
  // runner sees each one. $error is not used here, because one simulator
  // stops at the first.
  class jmm_frer_report;
    static string test_name;
    static bit    failed;
    static int    errors;

    static function void fail(string text);
      $display("TEST %s FAILED: %s", test_name, text);
      failed = 1;
      errors++;
    endfunction
  endclass

  `include "jmm_frer_consts.svh"

  typedef class jmm_frer_model;
  typedef class jmm_frer_scoreboard;
  typedef class jmm_frer_env;

  `include "jmm_frer_frame.svh"
  `include "jmm_frer_rcv_model.svh"
  `include "jmm_frer_apb.svh"
  `include "jmm_frer_host_driver.svh"
  `include "jmm_frer_port_driver.svh"
  `include "jmm_frer_monitor.svh"
  `include "jmm_frer_model.svh"
  `include "jmm_frer_scoreboard.svh"
  `include "jmm_frer_env.svh"
  `include "jmm_frer_network.svh"
  `include "jmm_frer_tests.svh"
  `include "jmm_frer_recovery_tests.svh"
  `include "jmm_frer_model_cases.svh"
endpackage
