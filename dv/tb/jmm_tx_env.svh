class jmm_tx_env;
  jmm_tx_cfg                  cfg;
  jmm_model_tx                model;
  jmm_scoreboard              scoreboard;
  jmm_bridge                  bridge;
  jmm_xgmii_monitor           monitor;
  jmm_rx_collector            collector;
  jmm_link_watcher            link_watcher;
  jmm_rx_env                  rx_env;
  virtual jmm_reset_if        reset_vif;

  bit                         counters_clear_on_read          = 0;
  longint                     reset_end_cycle                 = -1;  // first cycle after the last reset
  bit                  [31:0] counter_base[bit       [11:0]];

  function new(virtual jmm_axis_if #(32) eg[JMM_NUM_CLASSES], virtual jmm_xgmii_if xtx,
               virtual jmm_axis_if #(96) rxe, virtual jmm_axis_if #(96) rxp,
               virtual jmm_reset_if reset_vif, jmm_rx_env rx_env);
    cfg = new();
    model = new(cfg);
    scoreboard = new(cfg, model);
    bridge = new(model);
    foreach (eg[k]) bridge.port[k] = eg[k];
    monitor = new(scoreboard);
    monitor.vif = xtx;
    collector = new(scoreboard);
    link_watcher = new(model);
    link_watcher.vif = rx_env.xrx;
    collector.vif[1] = rxe;
    collector.vif[0] = rxp;
    this.reset_vif = reset_vif;
    this.rx_env = rx_env;
  endfunction

  task start();
    bridge.start();
    monitor.start();
    collector.start();
    link_watcher.start();
  endtask

  function void fail(string text);
    scoreboard.fail(text);
  endfunction

  task cycles(int count);
    repeat (count) @(posedge reset_vif.clk);
  endtask

  // REGISTERS
  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit err;
    rx_env.apb.write(addr, data, err);
    if (err) fail($sformatf("APB write of %08h to %03h answered with an error", data, addr));
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    rx_env.apb.read(addr, data, err);
    if (err) fail($sformatf("APB read of %03h answered with an error", addr));
  endtask

  // Class map and preemption, set in the block and in the model together.
  task configure(bit [7:0] express_classes, bit preempt, int add_frag_size = 0);
    bit [31:0] ctrl = 0;
    reg_write(JMM_REG_CLASS_EXPRESS, {24'h0, express_classes});
    if (preempt) begin
      ctrl[JMM_MM_CTRL_EN_BIT]   = 1'b1;
      ctrl[JMM_MM_CTRL_VDIS_BIT] = 1'b1;
    end
    ctrl[JMM_MM_CTRL_AFS_LSB+:2] = add_frag_size[1:0];
    reg_write(JMM_REG_MM_CTRL, ctrl);
    cfg.class_express  = express_classes;
    cfg.preempt_active = preempt;
    cfg.add_frag_size  = add_frag_size;
    cycles(4);
  endtask

  // Merge control written alone. The model is left to the caller, since
  // the active flag follows the verify exchange.
  task mm_ctrl(bit enable, bit verify_disable, int add_frag_size);
    bit [31:0] ctrl = 0;
    ctrl[JMM_MM_CTRL_EN_BIT] = enable;
    ctrl[JMM_MM_CTRL_VDIS_BIT] = verify_disable;
    ctrl[JMM_MM_CTRL_AFS_LSB+:2] = add_frag_size[1:0];
    reg_write(JMM_REG_MM_CTRL, ctrl);
  endtask

  task mm_status(output bit [31:0] status);
    reg_read(JMM_REG_MM_STATUS, status);
  endtask

  // Polls MM_STATUS until its verify status is the one wanted. Returns the
  // cycle it was first read, or -1.
  task wait_verify_status(bit [2:0] wanted, int max_cycles, output longint seen_cycle);
    bit [31:0] status;
    longint deadline = jmm_now() + max_cycles;
    seen_cycle = -1;
    while (jmm_now() <= deadline) begin
      mm_status(status);
      if (status[2:0] == wanted) begin
        seen_cycle = jmm_now();
        return;
      end
    end
  endtask

  // While the active flag may change, frames not yet on the wire may go
  // out in either mode.
  function void mode_uncertain(bit on);
    cfg.mode_uncertain = on;
    if (on)
      for (int i = 0; i < model.expected[0].size(); i++) begin
        model.expected[0][i].mode_either = 1;
        model.expected[0][i].mode_uncertain = 1;
      end
  endfunction

  // Partner or loopback on the receive XGMII, switched with the wire quiet.
  task use_partner(bit partner);
    drain(200000, "traffic before a partner change");
    rx_env.partner.wait_idle(20);
    rx_env.partner.mode = partner ? jmm_partner::PARTNER : jmm_partner::LOOPBACK;
    cfg.loopback = !partner;
    cycles(40);
  endtask

  // COUNTERS
  static function bit [11:0] counter_address(int event_index);
    case (event_index)
      JMM_TXEV_EXP_FRAME: return JMM_REG_CNT_TX_EXP_FRAMES;
      JMM_TXEV_EXP_ERROR: return JMM_REG_CNT_TX_EXP_ERRORS;
      JMM_TXEV_EXP_UNDERRUN: return JMM_REG_CNT_TX_EXP_UNDERRUNS;
      JMM_TXEV_EXP_DROP: return JMM_REG_CNT_TX_EXP_DROPS;
      JMM_TXEV_PRE_FRAME: return JMM_REG_CNT_TX_PRE_FRAMES;
      JMM_TXEV_PRE_ERROR: return JMM_REG_CNT_TX_PRE_ERRORS;
      JMM_TXEV_PRE_UNDERRUN: return JMM_REG_CNT_TX_PRE_UNDERRUNS;
      JMM_TXEV_PRE_DROP: return JMM_REG_CNT_TX_PRE_DROPS;
      JMM_TXEV_FRAG: return JMM_REG_CNT_FRAG_TX;
      default: return 12'hFFF;
    endcase
  endfunction

  // Takes a reading of every transmit counter and clears the model's events.
  task counters_mark();
    bit [31:0] value;
    for (int i = 0; i < JMM_TXEV_HOLD; i++) begin
      bit [11:0] addr = counter_address(i);
      reg_read(addr, value);
      counter_base[addr] = counters_clear_on_read ? 0 : value;
      model.events[i] = 0;
    end
    for (int s = 0; s < 2; s++) begin
      scoreboard.delivered[s] = 0;
      scoreboard.delivered_bad[s] = 0;
    end
    foreach (rx_counter_addr[i]) begin
      reg_read(rx_counter_addr[i], value);
      counter_base[rx_counter_addr[i]] = counters_clear_on_read ? 0 : value;
    end
  endtask

  static
  bit [11:0]
  rx_counter_addr[4] = '{
      JMM_REG_CNT_RX_EXP_FRAMES,
      JMM_REG_CNT_RX_EXP_ERRORS,
      JMM_REG_CNT_RX_PRE_FRAMES,
      JMM_REG_CNT_RX_PRE_ERRORS
  };

  // Compares counter deltas with the model since the last mark.
  task counters_check();
    bit [31:0] value;
    int expected_rx[4];
    for (int i = 0; i < JMM_TXEV_HOLD; i++) begin
      bit [11:0] addr = counter_address(i);
      reg_read(addr, value);
      if (value - counter_base[addr] != model.events[i])
        fail($sformatf(
             "counter at %03h moved by %0d, model %0d",
             addr,
             value - counter_base[addr],
             model.events[i]
             ));
    end
    if (!cfg.loopback) return;
    expected_rx[0] = scoreboard.delivered[1] - scoreboard.delivered_bad[1];
    expected_rx[1] = scoreboard.delivered_bad[1];
    expected_rx[2] = scoreboard.delivered[0] - scoreboard.delivered_bad[0];
    expected_rx[3] = scoreboard.delivered_bad[0];
    foreach (rx_counter_addr[i]) begin
      reg_read(rx_counter_addr[i], value);
      if (value - counter_base[rx_counter_addr[i]] != expected_rx[i])
        fail($sformatf(
             "receive counter at %03h moved by %0d, %0d frames delivered",
             rx_counter_addr[i],
             value - counter_base[rx_counter_addr[i]],
             expected_rx[i]
             ));
    end
  endtask

  // TRAFFIC
  function jmm_frame make_frame(int cls, int length, longint arrival = 0);
    jmm_frame f = new();
    f.cls = cls;
    f.tag = $urandom;
    f.ts_request = 0;
    f.set_length(length);
    f.arrival_cycle = arrival;
    return f;
  endfunction

  function void send(jmm_frame f);
    bridge.push(f);
  endfunction

  // Waits until the bridge is empty and every frame is accounted for.
  task drain(int max_cycles = 200000, string what = "traffic");
    int waited = 0;
    while ((bridge.pending() > 0 || scoreboard.outstanding() > 0) && waited < max_cycles) begin
      @(posedge reset_vif.clk);
      waited++;
    end
    if (waited >= max_cycles)
      fail($sformatf(
           "%s not drained after %0d cycles: %0d at the bridge, %0d expected",
           what,
           max_cycles,
           bridge.pending(),
           scoreboard.outstanding()
           ));
    cycles(40);
    scoreboard.settle();
  endtask

  // RESET
  // Asserted between edges so the asynchronous path is used.
  task assert_reset();
    bridge.abort_request = 1;
    monitor.enabled = 0;
    collector.enabled = 0;
    #(JMM_CLOCK_PERIOD_NS / 4);
    reset_vif.rst_n = 1'b0;
  endtask

  // Released just after a rising edge, so the next cycle is the first one out of reset.
  task release_reset();
    @(posedge reset_vif.clk);
    reset_vif.rst_n <= 1'b1;
    reset_end_cycle = jmm_now() + 1;
    monitor.restart();
    collector.restart();
    link_watcher.restart();
    monitor.enabled   = 1;
    collector.enabled = 1;
  endtask

  // Model state after a reset of the block.
  function void reset_model();
    bridge.flush();
    cfg.class_express = JMM_CLASS_EXPRESS_RESET;
    cfg.preempt_active = 0;
    cfg.add_frag_size = 0;
    cfg.max_frame_octets = JMM_MAX_FRAME_LEN_RESET;
    scoreboard.restart();
  endfunction

  function bit passed();
    return scoreboard.errors == 0;
  endfunction

  function void report();
    scoreboard.coverage.report();
    scoreboard.wait_checker.report();
    if (scoreboard.kcut_words > 0)
      $display(
          "CUT_TIMING K_cut%s, %0d cuts and %0d words where a cut was allowed",
          scoreboard.kcut_text(),
          scoreboard.kcut_cuts,
          scoreboard.kcut_words
      );
    $display(
        "SCOREBOARD express %0d preemptable %0d on the wire, %0d and %0d delivered, %0d gaps checked",
        scoreboard.matched[1], scoreboard.matched[0], scoreboard.delivered[1],
        scoreboard.delivered[0], scoreboard.gap_checks);
  endfunction
endclass
