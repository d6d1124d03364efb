`timescale 1ns / 1ps

module tb_top #(
    parameter integer HAS_GATE = 1,
    parameter integer HAS_TSU  = 1
);
  import jmm_tb_pkg::*;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #(JMM_CLOCK_PERIOD_NS / 2) clk = ~clk;

  jmm_reset_if reset_if (.clk(clk));
  wire rst_n = reset_if.rst_n;

  // INTERFACES
  jmm_axis_if #(.TUSER_W(32)) eg_if[8] (.clk(clk));
  jmm_axis_if #(.TUSER_W(96)) rxe_if (.clk(clk));
  jmm_axis_if #(.TUSER_W(96)) rxp_if (.clk(clk));
  jmm_xgmii_if xtx_if (.clk(clk));
  jmm_xgmii_if xrx_if (.clk(clk));
  jmm_apb_if apb_if (.clk(clk));

  wire                      [511:0] eg_tdata;
  wire                      [ 63:0] eg_tkeep;
  wire                      [  7:0] eg_tvalid;
  wire                      [  7:0] eg_tready;
  wire                      [  7:0] eg_tlast;
  wire                      [255:0] eg_tuser;
  wire                              irq;

  virtual jmm_axis_if #(32)         eg_vif    [8];

  for (genvar k = 0; k < 8; k++) begin : g_class
    assign eg_tdata[64*k+:64] = eg_if[k].tdata;
    assign eg_tkeep[8*k+:8]   = eg_if[k].tkeep;
    assign eg_tvalid[k]       = eg_if[k].tvalid;
    assign eg_tlast[k]        = eg_if[k].tlast;
    assign eg_tuser[32*k+:32] = eg_if[k].tuser;
    assign eg_if[k].tready    = eg_tready[k];
    initial eg_vif[k] = eg_if[k];
  end

  assign rxe_if.tready = 1'b1;
  assign rxp_if.tready = 1'b1;

  // DESIGN
  jmm_top #(
      .HAS_GATE(HAS_GATE),
      .HAS_TSU (HAS_TSU)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .eg_tdata  (eg_tdata),
      .eg_tkeep  (eg_tkeep),
      .eg_tvalid (eg_tvalid),
      .eg_tready (eg_tready),
      .eg_tlast  (eg_tlast),
      .eg_tuser  (eg_tuser),
      .rxe_tdata (rxe_if.tdata),
      .rxe_tkeep (rxe_if.tkeep),
      .rxe_tvalid(rxe_if.tvalid),
      .rxe_tlast (rxe_if.tlast),
      .rxe_tuser (rxe_if.tuser),
      .rxp_tdata (rxp_if.tdata),
      .rxp_tkeep (rxp_if.tkeep),
      .rxp_tvalid(rxp_if.tvalid),
      .rxp_tlast (rxp_if.tlast),
      .rxp_tuser (rxp_if.tuser),
      .xgmii_txd (xtx_if.d),
      .xgmii_txc (xtx_if.c),
      .xgmii_rxd (xrx_if.d),
      .xgmii_rxc (xrx_if.c),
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

  // PORT VALUES IN RESET
  int reset_violations = 0;

  function automatic void port_fault(string text);
    reset_violations++;
    jmm_report::first_failure(text);
    $error("%s", text);
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (eg_tready !== 8'h00) port_fault($sformatf("eg_tready %02h in reset", eg_tready));
      if ({rxe_if.tvalid, rxe_if.tlast, rxe_if.tuser, rxp_if.tvalid, rxp_if.tlast, rxp_if.tuser}
          !== '0)
        port_fault("receive tvalid, tlast or tuser not 0 in reset");
      if ({apb_if.pready, apb_if.prdata, apb_if.pslverr} !== '0)
        port_fault("pready, prdata or pslverr not 0 in reset");
      if (xtx_if.d !== {8{WIRE_IDLE}} || xtx_if.c !== 8'hFF)
        port_fault($sformatf("xgmii_txd %016h txc %02h in reset", xtx_if.d, xtx_if.c));
      if (irq !== 1'b0) port_fault("irq not 0 in reset");
    end else if ($countones(eg_tready) > 2) begin
      port_fault($sformatf("eg_tready %02h has more than two classes ready", eg_tready));
    end
  end

  // The reset is also checked between edges, where it is asserted.
  always @(negedge clk) begin
    if (rst_n === 1'b0 && eg_tready !== 8'h00) port_fault("eg_tready high after reset asserted");
  end

  // WATCHDOG
  longint watchdog_cycles = 4_000_000;
  longint cycle_count = 0;
  string  test_name = "";

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count == watchdog_cycles) begin
      jmm_report::first_failure($sformatf("cycle watchdog expired after %0d cycles", watchdog_cycles
                                ));
      $error("cycle watchdog expired after %0d cycles", watchdog_cycles);
      $finish;
    end
  end

  always @(irq) if (rx_env != null) rx_env.set_irq(irq);

  // TEST SELECTION
  jmm_rx_env    rx_env;
  jmm_tx_env    tx_env;
  jmm_top_tests top_tests;

  initial begin
    int unsigned seed;
    bit passed;
    string reason;

    // Asserted just after time 0 so both simulators see a falling edge.
    reset_if.rst_n = 1'b1;
    #0.1 reset_if.rst_n = 1'b0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    seed = $urandom;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    jmm_report::test_name = test_name;
    $display("TESTBENCH test %s seed %0d HAS_GATE %0d HAS_TSU %0d", test_name, seed, HAS_GATE,
             HAS_TSU);

    rx_env = new(xtx_if, xrx_if, rxe_if, rxp_if, apb_if);
    rx_env.reset_vif = reset_if;
    rx_env.set_irq(irq);
    rx_env.attach_egress(eg_vif);
    rx_env.has_gate = HAS_GATE;
    rx_env.has_tsu  = HAS_TSU;
    tx_env = new(eg_vif, xtx_if, rxe_if, rxp_if, reset_if, rx_env);
    top_tests = new(tx_env);
    jmm_cover::attach(tx_env, rx_env);
    rx_env.apb.init();
    tx_env.bridge.idle_ports();
    xrx_if.d = {8{WIRE_IDLE}};
    xrx_if.c = 8'hFF;

    repeat (10) @(posedge clk);
    reset_if.rst_n <= 1'b1;
    tx_env.reset_end_cycle = jmm_now() + 1;
    repeat (2) @(posedge clk);

    if (top_tests.has_test(test_name)) begin
      rx_env.partner.mode = jmm_partner::LOOPBACK;
      rx_env.start();
      tx_env.start();
      repeat (20) @(posedge clk);
      top_tests.run(test_name, passed);
      reason = tx_env.scoreboard.first_error;
      if (rx_env.failures > 0 && top_tests.receive_checked) begin
        passed = 0;
        if (reason == "") reason = rx_env.reason;
      end
    end else if (rx_env.has_test(test_name)) begin
      rx_env.start();
      rx_env.run(test_name, passed);
      reason = "see the errors above";
    end else begin
      passed = 0;
      reason = "unknown test";
    end

    if (reset_violations > 0) begin
      passed = 0;
      if (reason == "") reason = $sformatf("%0d port faults", reset_violations);
    end
    jmm_cover::report(passed && !jmm_report::failed);
    if (passed && !jmm_report::failed) $display("TEST %s PASSED", test_name);
    else begin
      jmm_report::first_failure(reason);
      $error("test %s failed", test_name);
    end
    $finish;
  end
endmodule
