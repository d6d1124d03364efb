`timescale 1ns / 1ps

module tb_frer;
  import jmm_frer_tb_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #(CLOCK_PERIOD_NS / 2) clk = ~clk;

  // INTERFACES
  jmm_frer_axis_if htx_if (.clk(clk));
  jmm_frer_axis_if atx_if (.clk(clk));
  jmm_frer_axis_if btx_if (.clk(clk));
  jmm_frer_axis_if arx_if (.clk(clk));
  jmm_frer_axis_if brx_if (.clk(clk));
  jmm_frer_axis_if hrx_if (.clk(clk));
  jmm_frer_apb_if apb_if (.clk(clk));
  jmm_frer_ctl_if ctl_if (.clk(clk));

  wire        htx_tready;
  wire        irq;
  wire [10:0] atx_tuser;
  wire [10:0] btx_tuser;
  wire [35:0] hrx_tuser;
  assign atx_if.tuser = {25'h0, atx_tuser};
  assign btx_if.tuser = {25'h0, btx_tuser};
  assign hrx_if.tuser = hrx_tuser;
  assign htx_if.tready = htx_tready;
  assign arx_if.tready = 1'b1;
  assign brx_if.tready = 1'b1;
  assign ctl_if.irq = irq;

  // DESIGN
  jmm_frer u_dut (
      .clk       (clk),
      .rst_n     (ctl_if.rst_n),
      .htx_tdata (htx_if.tdata),
      .htx_tkeep (htx_if.tkeep),
      .htx_tlast (htx_if.tlast),
      .htx_tuser (htx_if.tuser[12:0]),
      .htx_tvalid(htx_if.tvalid),
      .htx_tready(htx_tready),
      .atx_tdata (atx_if.tdata),
      .atx_tkeep (atx_if.tkeep),
      .atx_tlast (atx_if.tlast),
      .atx_tuser (atx_tuser),
      .atx_tvalid(atx_if.tvalid),
      .atx_tready(atx_if.tready),
      .btx_tdata (btx_if.tdata),
      .btx_tkeep (btx_if.tkeep),
      .btx_tlast (btx_if.tlast),
      .btx_tuser (btx_tuser),
      .btx_tvalid(btx_if.tvalid),
      .btx_tready(btx_if.tready),
      .arx_tdata (arx_if.tdata),
      .arx_tkeep (arx_if.tkeep),
      .arx_tlast (arx_if.tlast),
      .arx_tuser (arx_if.tuser[0]),
      .arx_tvalid(arx_if.tvalid),
      .brx_tdata (brx_if.tdata),
      .brx_tkeep (brx_if.tkeep),
      .brx_tlast (brx_if.tlast),
      .brx_tuser (brx_if.tuser[0]),
      .brx_tvalid(brx_if.tvalid),
      .hrx_tdata (hrx_if.tdata),
      .hrx_tkeep (hrx_if.tkeep),
      .hrx_tlast (hrx_if.tlast),
      .hrx_tuser (hrx_tuser),
      .hrx_tvalid(hrx_if.tvalid),
      .hrx_tready(hrx_if.tready),
      .port_up   (ctl_if.port_up),
      .paddr     (apb_if.paddr),
      .psel      (apb_if.psel),
      .penable   (apb_if.penable),
      .pwrite    (apb_if.pwrite),
      .pwdata    (apb_if.pwdata),
      .pstrb     (apb_if.pstrb),
      .pprot     (apb_if.pprot),
      .prdata    (apb_if.prdata),
      .pready    (apb_if.pready),
      .pslverr   (apb_if.pslverr),
      .irq       (irq)
  );

  // APB RULES
  // An access completes within the wait-state bound, with no wait state
  // except a write of IND_CMD, and never with pslverr. The bounds hold for
  // accesses that start once the block is initialised. The tighter one holds
  // for an IND_CMD write whose setup cycle is IND_CMD_SPACING or more after
  // the completing edge of the previous IND_CMD access.
  longint apb_cycle = 0;
  longint ind_cmd_done = -1000;  // completing edge of the last IND_CMD write

  always @(posedge clk) begin
    apb_cycle <= apb_cycle + 1;
    if (apb_if.psel && apb_if.penable && apb_if.pready === 1'b1 && apb_if.pwrite &&
        apb_if.paddr == REG_IND_CMD)
      ind_cmd_done <= apb_cycle;
  end

  apb_spaced_wait_bound :
  assert property (@(posedge clk) disable iff (ctl_if.rst_n !== 1'b1)
    (apb_if.psel && !apb_if.penable && ctl_if.initialised && apb_if.pwrite &&
     apb_if.paddr == REG_IND_CMD && apb_cycle - ind_cmd_done >= IND_CMD_SPACING)
      ##1 (apb_if.psel && apb_if.penable) |-> ##[0:APB_SPACED_WAIT_BOUND] apb_if.pready)
  else
    jmm_frer_report::fail($sformatf(
                          "IND_CMD write %0d cycles after the previous one completed longer than %0d wait states at cycle %0d",
                          IND_CMD_SPACING, APB_SPACED_WAIT_BOUND, cycle_now()));

  apb_wait_bound :
  assert property (@(posedge clk) disable iff (ctl_if.rst_n !== 1'b1)
    (apb_if.psel && !apb_if.penable && ctl_if.initialised) ##1 (apb_if.psel && apb_if.penable)
      |-> ##[0:APB_WAIT_BOUND] apb_if.pready)
  else
    jmm_frer_report::fail($sformatf("APB %s of 0x%03h longer than %0d wait states at cycle %0d",
                                    apb_if.pwrite ? "write" : "read", apb_if.paddr,
                                    APB_WAIT_BOUND, cycle_now()));

  apb_no_wait :
  assert property (@(posedge clk) disable iff (ctl_if.rst_n !== 1'b1)
    (apb_if.psel && apb_if.penable && !(apb_if.pwrite && apb_if.paddr == REG_IND_CMD))
      |-> apb_if.pready)
  else jmm_frer_report::fail($sformatf("APB access of 0x%03h with a wait state", apb_if.paddr));

  apb_no_error :
  assert property (@(posedge clk) disable iff (ctl_if.rst_n !== 1'b1)
    (apb_if.psel && apb_if.penable && apb_if.pready) |-> !apb_if.pslverr)
  else jmm_frer_report::fail("pslverr asserted");

  // PORTS IN RESET
  always @(posedge clk) begin
    if (ctl_if.rst_n === 1'b0) begin
      if (htx_tready !== 1'b0) jmm_frer_report::fail("htx_tready not low in reset");
      if ({atx_if.tvalid, btx_if.tvalid, hrx_if.tvalid} !== 3'b000)
        jmm_frer_report::fail("an output tvalid not low in reset");
      if (irq !== 1'b0) jmm_frer_report::fail("irq not low in reset");
    end
  end

  // TEST SELECTION
  jmm_frer_env   env;
  jmm_frer_tests tests;

  initial begin
    string test_name;
    int unsigned seed;
    longint limit;

    ctl_if.rst_n = 1'b1;
    #0.1 ctl_if.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    jmm_frer_report::test_name = test_name;
    seed = $urandom;
    $display("TESTBENCH test %s first random %0d", test_name, seed);

    env = new(htx_if, atx_if, btx_if, arx_if, brx_if, hrx_if, apb_if, ctl_if);
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog_limit = limit;
    tests = new(env);
    env.init_levels();
    env.start();
    // Every test starts with both receive ports resynchronised.
    repeat (10) @(posedge clk);
    env.reset_release();
    env.consume_resync();

    case (test_name)
      "smoke": tests.smoke();
      "htx_every_length_plain": tests.htx_every_length(0, 0);
      "htx_every_length_tagged": tests.htx_every_length(1, 0);
      "htx_every_length_vlan": tests.htx_every_length(1, 1);
      "htx_every_length_vlan_plain": tests.htx_every_length(0, 1);
      "htx_seq_wrap": tests.htx_seq_wrap();
      "htx_already_tagged": tests.htx_already_tagged();
      "htx_gen_reset": tests.htx_gen_reset();
      "htx_max_length": tests.htx_max_length();
      "htx_length_mismatch": tests.htx_length_mismatch();
      "htx_port_down": tests.htx_port_down();
      "htx_admission_stall": tests.htx_admission_stall();
      "rx_every_length": tests.rx_every_length(0);
      "rx_every_length_no_gap": tests.rx_every_length(1);
      "rx_errors": tests.rx_errors();
      "rx_overflow": tests.rx_overflow();
      "rx_oversubscribed": tests.rx_oversubscribed();
      "reset_resync": tests.reset_resync();
      "reset_mid_traffic": tests.reset_mid_traffic();
      "sid_keys": tests.sid_keys();
      "sid_tpid": tests.sid_tpid();
      "sid_commit_mid_frame": tests.sid_commit_mid_frame();
      "latency_idle": tests.latency_idle();
      "hrx_back_to_back": tests.hrx_back_to_back();
      "random_traffic", "random_init": tests.random_traffic();
      "registers": tests.registers();
      "rx_short_frames": tests.rx_short_frames();
      "htx_short_frames": tests.htx_short_frames();
      "rx_frame_cap": tests.rx_frame_cap();
      "rx_buffer_free": tests.rx_buffer_free();
      "rx_discard_words": tests.rx_discard_words();
      "rx_discard_wait": tests.rx_discard_wait();
      "rx_short_back_to_back": tests.rx_short_back_to_back();
      "sid_commit_window": tests.sid_commit_window();
      "sid_tpid_window": tests.sid_tpid_window();
      "htx_gen_reset_window": tests.htx_gen_reset_window();
      "htx_receive_load": tests.htx_receive_load();
      "apb_ind_cmd_spacing": tests.apb_ind_cmd_spacing();
      // RECOVERY TESTS
      "frer_model_selftest": jmm_frer_recovery_tests::run_test(env, test_name);
      "frer_network_selftest": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_vector_window": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_match": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_individual": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_same_cycle": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_config_next_slot": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_stale_commit": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_rogue_tagless": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_indirect_access": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_mid_traffic_writes": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_timer_expiry": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_tick_same_cycle": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_individual_repeat": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_path_dead": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_line_rate": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_line_rate_lengths": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_oversubscribed": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_random_network": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_random_backpressure": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_random_init": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_random_reset": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_rogue_timeout": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_tick_host_stall": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_poll_line_rate": jmm_frer_recovery_tests::run_test(env, test_name);
      "rcv_strip_short": jmm_frer_recovery_tests::run_test(env, test_name);
      // END RECOVERY TESTS
      // RECOVERY PIPELINE MODEL CASES
      "frer_fwd_same_stream_both_ports": jmm_frer_model_cases::run_case(env, test_name);
      "frer_fwd_config_then_frame": jmm_frer_model_cases::run_case(env, test_name);
      "frer_fwd_tick_then_frame": jmm_frer_model_cases::run_case(env, test_name);
      "frer_issue_phase_sweep": jmm_frer_model_cases::run_case(env, test_name);
      "frer_order_late_descriptor_a": jmm_frer_model_cases::run_case(env, test_name);
      "frer_apb_wait_under_traffic": jmm_frer_model_cases::run_case(env, test_name);
      "frer_dec_fifo_host_stall": jmm_frer_model_cases::run_case(env, test_name);
      default: jmm_frer_report::fail($sformatf("no test named %s", test_name));
    endcase

    env.finish();
    if (!jmm_frer_report::failed) $display("TEST %s PASSED", test_name);
    else $display("TEST %s ENDED: %0d checks failed", test_name, jmm_frer_report::errors);
    $finish;
  end
endmodule
