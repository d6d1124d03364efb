`timescale 1ns / 1ps

// Reset driven by the testbench classes
interface jmm_reset_if (
    input logic clk
);
  logic rst_n;
endinterface

package jmm_tb_pkg;
  import std::*;

  `include "jmm_defs.vh"

  localparam real JMM_CLOCK_PERIOD_NS = 2.56;
  localparam real JMM_FIRST_EDGE_NS = 1.28;

  // Index of the last rising edge at or before now. Derived from the time
  // so that threads woken by the same edge all read the same value.
  function automatic longint jmm_now();
    return longint'($floor(($realtime - JMM_FIRST_EDGE_NS) / JMM_CLOCK_PERIOD_NS + 0.001));
  endfunction

  // One simulator stops at the first $error, so the result line is printed
  // before it.
  class jmm_report;
    static string test_name;
    static bit    failed;

    static function void first_failure(string text);
      if (!failed) $display("TEST %s FAILED: %s", test_name, text);
      failed = 1;
    endfunction
  endclass

  `include "rx/jmm_dpi_imports.svh"
  `include "rx/jmm_wire_codes.svh"

  typedef class jmm_scoreboard;
  typedef class jmm_model_tx;

  `include "jmm_frame.svh"
  `include "jmm_model_tx.svh"
  `include "jmm_coverage.svh"
  `include "jmm_wait_checker.svh"
  `include "jmm_scoreboard.svh"
  `include "jmm_bridge.svh"
  `include "jmm_xgmii_monitor.svh"
  `include "jmm_rx_collector.svh"

  `include "rx/jmm_apb_bfm.svh"
  `include "rx/jmm_partner.svh"
  `include "rx/jmm_model_rx.svh"
  `include "rx/jmm_rx_monitor.svh"
  `include "rx/jmm_rx_env.svh"

  `include "jmm_tx_env.svh"
  `include "jmm_time_model.svh"
  `include "jmm_merge_tests.svh"
  `include "jmm_time_tests.svh"
  `include "jmm_cover_tests.svh"
  `include "jmm_egress_tests.svh"
  `include "jmm_fit_model.svh"
  `include "jmm_gate_fit_tests.svh"
  `include "jmm_start_order_tests.svh"
  `include "jmm_gate_change_tests.svh"
  `include "jmm_hold_tests.svh"
  `include "jmm_review_tests.svh"
  `include "jmm_top_tests.svh"
endpackage
