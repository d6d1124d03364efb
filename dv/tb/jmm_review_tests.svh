class jmm_review_tests;
  jmm_tx_env     env;
  jmm_apb_bfm    apb;
  jmm_time_tests clock;
  bit            has_gate;
  bit            has_tsu;
  string         test_name;

  localparam longint Guard = 1024;
  localparam longint Second = 1_000_000_000;
  localparam longint Advance = 128;

  function new(jmm_tx_env env);
    this.env = env;
    apb = env.rx_env.apb;
    clock = new(env);
  endfunction

  static function bit has_test(string name);
    return name inside {"hold_before_first_list", "step_clears_pending_hold",
                        "gate_status_step_cycles", "time_incr_write_cycle", "respond_order_window"};
  endfunction

  task run(string name);
    bit [31:0] caps;
    env.reg_read(JMM_REG_CAPS, caps);
    has_gate = caps[JMM_CAPS_GATE_BIT];
    has_tsu = caps[JMM_CAPS_TSU_BIT];
    clock.has_gate = has_gate;
    clock.has_tsu = has_tsu;
    test_name = name;
    case (name)
      "hold_before_first_list": hold_before_first_list();
      "step_clears_pending_hold": step_clears_pending_hold();
      "gate_status_step_cycles": gate_status_step_cycles();
      "time_incr_write_cycle": time_incr_write_cycle();
      "respond_order_window": respond_order_window();
      default: env.fail($sformatf("no test named %s", name));
    endcase
  endtask

  function void check(bit condition, string text);
    if (!condition) env.fail({test_name, ": ", text});
  endfunction

  function longint ns_at(longint cycle);
    return longint'(clock.time_model.ns_at(cycle));
  endfunction

  // Time in ns counted from second 7, where every test sets the clock
  function longint cycle_at(longint t);
    return clock.first_cycle_at(longint'(7 * Second + t));
  endfunction

  function longint local_ns(longint cycle);
    return ns_at(cycle) - 7 * Second;
  endfunction

  // GATE HELPERS
  task gate_absent();
    bit [31:0] value;
    $display("%s: gate not built, gate steps skipped", test_name);
    env.reg_read(JMM_REG_GATE_STATUS, value);
    check(value == 0, $sformatf("GATE_STATUS %08h without the gate", value));
  endtask

  // Gate off, the clock at second 7, a list in the administrative bank
  task prepare(bit [7:0] gates[], bit [1:0] ops[], longint intervals[], longint base);
    longint cycle_time = 0;
    env.reg_write(JMM_REG_GATE_CTRL, 0);
    env.cycles(4);
    clock.set_time(48'd7, 30'd0, 32'd0);
    env.reg_write(JMM_REG_GATE_HOLD_ADVANCE, 32'(Advance));
    env.reg_write(JMM_REG_GATE_ADMIN_STATES, 32'hFF);
    foreach (gates[i]) begin
      clock.write_entry(i, gates[i], ops[i], 32'(intervals[i]));
      cycle_time += intervals[i];
    end
    env.reg_write(JMM_REG_GATE_ADMIN_LEN, gates.size());
    env.reg_write(JMM_REG_GATE_ADMIN_CYCLE, 32'(cycle_time));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_NS, 32'(base));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_SL, 7);
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_SH, 0);
  endtask

  // Enable and request; returns the change time in local ns
  task request(longint base, longint cycle_time, output longint t_change);
    longint request_ns;
    env.reg_write(JMM_REG_GATE_CTRL, 32'h3);
    request_ns = local_ns(apb.complete_cycle + 1);
    t_change = jmm_gate_model::change_time(request_ns, base, cycle_time);
  endtask

  task wait_until(longint cycle);
    while (jmm_now() < cycle) env.cycles(1);
  endtask

  task read_status(output bit [31:0] value, output longint cycle);
    env.reg_read(JMM_REG_GATE_STATUS, value);
    cycle = apb.access_cycle;
  endtask

  // HOLD BEFORE THE FIRST LIST
  // Entry 0 is SetGateStates of 64 ns, entry 1 Set-And-Hold-MAC. The hold
  // walker enters entry 0 at t_ch - 128, which holds nothing, and entry 1 at
  // t_ch - 64, from which hold is asserted until the release entry.
  task hold_before_first_list();
    bit [7:0] gates[] = '{8'hFF, 8'hFF, 8'hFF};
    bit [1:0] ops[] = '{JMM_GCL_OP_SET, JMM_GCL_OP_HOLD, JMM_GCL_OP_RELEASE};
    longint intervals[] = '{64, 2000, 2000};
    longint base = 30_000;
    bit covered[longint];
    int reads = 0;
    if (!has_gate) begin
      gate_absent();
      return;
    end
    env.configure(8'hF0, 1, 0);
    env.use_partner(1);
    env.cfg.hold_possible = 1;
    for (int pass = 0; pass < 3; pass++) begin
      longint t_change;
      longint rise;  // first cycle with hold asserted
      longint release_cycle;
      longint window_start;
      longint window_end;
      jmm_frame early;
      jmm_frame held;
      prepare(gates, ops, intervals, base);
      request(base, 4064, t_change);
      check(t_change == base, $sformatf("change time %0d ns, base %0d ns", t_change, base));
      rise = cycle_at(t_change - 64) + 1;
      release_cycle = cycle_at(t_change + 64 + 2000) + 1;
      window_start = cycle_at(t_change - 200);
      window_end = cycle_at(t_change + 64) + 4;

      // wire: a frame started between the two advance points is not held,
      // and is cut once hold rises; one presented after the rise waits
      early = env.make_frame(0, 1514, cycle_at(t_change - Advance) + 1);
      held = env.make_frame(1, 300, rise + 6);
      if (pass == 0) begin
        env.send(early);
        env.send(held);
      end

      wait_until(window_start + pass);
      while (jmm_now() < window_end) begin
        bit [31:0] value;
        longint a;
        read_status(value, a);
        reads++;
        covered[a-rise] = 1;
        if (value[3] != (a >= rise))
          env.fail($sformatf(
                   "%s: GATE_STATUS %08h read in cycle %0d (%0d ns, t_ch %0d ns): hold %0d expected, rising in cycle %0d",
                   test_name, value, a, local_ns(a), t_change, a >= rise, rise));
        if (value[15:8] != 8'hFF)
          check(0, $sformatf("GATE_STATUS %08h in cycle %0d: gates FF expected", value, a));
      end
      if (pass == 0) begin
        env.drain(20000, "hold traffic");
        check(early.wire_start_cycle >= 0 && early.wire_start_cycle < rise, $sformatf(
              "%s presented in cycle %0d: /S/ in cycle %0d, hold rises in cycle %0d (t_ch - 64 ns), its advance point t_ch - 128 ns in cycle %0d",
              early.describe(), early.head_cycle, early.wire_start_cycle, rise,
              cycle_at(t_change - Advance)));
        check(early.mpackets > 1, $sformatf(
              "%s in flight when hold rose in cycle %0d sent in %0d mPacket(s)", early.describe(),
              rise, early.mpackets));
        check(held.wire_start_cycle > release_cycle, $sformatf(
              "%s presented in cycle %0d under hold: /S/ in cycle %0d, release in force in cycle %0d",
              held.describe(), held.head_cycle, held.wire_start_cycle, release_cycle));
      end
    end
    for (int k = -40; k < 20; k++)
      check(covered.exists(k), $sformatf("no GATE_STATUS read %0d cycles from the hold rise", k));
    $display("%s: %0d GATE_STATUS reads around the hold rise", test_name, reads);
    env.reg_write(JMM_REG_GATE_CTRL, 0);
    env.cfg.hold_possible = 0;
    env.use_partner(0);
  endtask

  // TIME STEP WHILE THE FIRST LIST IS PENDING
  // Entry 0 is Set-And-Hold-MAC and the hold walker has entered it. An offset
  // of -10^6 ns clears pending_holds, so hold falls and rises again only
  // HOLD_ADVANCE before the recomputed change time.
  task step_clears_pending_hold();
    bit [7:0] gates[] = '{8'hFF, 8'hFF};
    bit [1:0] ops[] = '{JMM_GCL_OP_HOLD, JMM_GCL_OP_RELEASE};
    longint intervals[] = '{2000, 2000};
    longint base = 0;  // past, which is no error for the first list
    int reads = 0;
    bit covered_after[longint];
    bit covered_rise[longint];
    if (!has_gate) begin
      gate_absent();
      return;
    end
    env.configure(8'hF0, 1, 0);
    env.use_partner(1);
    env.cfg.hold_possible = 1;
    for (int pass = 0; pass < 3; pass++) begin
      longint t_change;
      longint t_moved;
      longint e;
      longint rise;
      longint old_rise;
      bit [31:0] value;
      longint a;
      jmm_frame held;
      prepare(gates, ops, intervals, base);
      request(base, 4000, t_change);
      old_rise = cycle_at(t_change - Advance) + 1;
      wait_until(cycle_at(t_change - 90));
      read_status(value, a);
      check(value[3] == 1 && value[0] == 1, $sformatf(
            "GATE_STATUS %08h in cycle %0d (%0d ns), t_ch %0d ns: pending and hold expected",
            value, a, local_ns(a), t_change));
      held = env.make_frame(2, 300, jmm_now() + 1);
      if (pass == 0) env.send(held);
      env.cycles(2);

      env.reg_write(JMM_REG_TIME_OFFSET, -32'sd1_000_000);
      clock.time_model.step(apb.complete_cycle + 4, -1_000_000);
      e = apb.complete_cycle + 5;
      check(ns_at(e - 1) < 7 * Second + t_change, $sformatf(
            "step in cycle %0d came after the change time %0d ns", e, t_change));
      t_moved = jmm_gate_model::change_time(local_ns(e), base, 4000);
      rise = cycle_at(t_moved - Advance) + 1;
      env.cycles(pass);

      // hold low after the step, two cycles allowed for the step itself
      while (jmm_now() < e + 40) begin
        read_status(value, a);
        reads++;
        if (a < e + 3) continue;
        covered_after[a-e] = 1;
        if (value[3] != 0 || value[2:0] != 3'b001)
          env.fail($sformatf(
                   "%s: GATE_STATUS %08h read in cycle %0d, step in cycle %0d: hold 0 and only the pending bit expected until cycle %0d (recomputed t_ch %0d ns)",
                   test_name, value, a, e, rise, t_moved));
      end
      while (jmm_now() < rise - 5020) begin
        env.cycles(5000);
        read_status(value, a);
        reads++;
        if (value[3] != 0 || value[2:0] != 3'b001)
          env.fail($sformatf(
                   "%s: GATE_STATUS %08h read in cycle %0d, step in cycle %0d: hold 0 and only the pending bit expected until cycle %0d (recomputed t_ch %0d ns)",
                   test_name, value, a, e, rise, t_moved));
      end
      wait_until(rise - 20 + pass);
      while (jmm_now() < rise + 20) begin
        read_status(value, a);
        reads++;
        covered_rise[a-rise] = 1;
        if (value[3] != (a >= rise) || value[2:0] != 3'b001)
          env.fail($sformatf(
                   "%s: GATE_STATUS %08h read in cycle %0d (%0d ns): hold %0d expected, rising in cycle %0d (recomputed t_ch %0d ns)",
                   test_name, value, a, local_ns(a), a >= rise, rise, t_moved));
      end
      if (pass == 0) begin
        env.drain(20000, "held frame");
        check(held.wire_start_cycle > e && held.wire_start_cycle < rise, $sformatf(
              "%s held before the step in cycle %0d: /S/ in cycle %0d, expected before hold rises again in cycle %0d",
              held.describe(), e, held.wire_start_cycle, rise));
      end
    end
    for (int k = 3; k < 36; k++)
      check(covered_after.exists(k), $sformatf("no read in cycle e + %0d", k));
    for (int k = -16; k < 16; k++)
      check(covered_rise.exists(k), $sformatf("no read %0d cycles from the hold rise", k));
    $display("%s: %0d GATE_STATUS reads", test_name, reads);
    env.reg_write(JMM_REG_GATE_CTRL, 0);
    env.cfg.hold_possible = 0;
    env.use_partner(0);
  endtask

  // GATE_STATUS[2] AROUND A STEP AND THE RESTART
  // Bit 2 reads 1 from e + 1, with e the first cycle after the step, and 0
  // again from c_e + 2, with c_e the first cycle at the restart time.
  task gate_status_step_cycles();
    bit [7:0] gates[] = '{8'hFF, 8'h0F};
    bit [1:0] ops[] = '{JMM_GCL_OP_SET, JMM_GCL_OP_SET};
    longint intervals[] = '{1000, 1000};
    longint base = 0;
    int reads = 0;
    bit covered_step[longint];
    bit covered_restart[longint];
    int mismatches = 0;
    if (!has_gate) begin
      gate_absent();
      return;
    end
    for (int pass = 0; pass < 6; pass++) begin
      longint t_change;
      longint e;
      longint restart;
      longint c_restart;
      longint offset = pass < 3 ? 3000 : -2500;
      bit [31:0] value;
      longint a;
      prepare(gates, ops, intervals, base);
      request(base, 2000, t_change);
      wait_until(cycle_at(t_change + 700));
      read_status(value, a);
      check(value[2:0] == 3'b010, $sformatf("GATE_STATUS %08h with the list running", value));

      // reads up to the write
      repeat (5) begin
        read_status(value, a);
        reads++;
        if (value[2] != 0) check(0, $sformatf("GATE_STATUS %08h in cycle %0d before the step", value, a));
      end
      env.reg_write(JMM_REG_TIME_OFFSET, 32'(offset));
      clock.time_model.step(apb.complete_cycle + 4, int'(offset));
      e = apb.complete_cycle + 5;
      restart = jmm_gate_model::change_time(local_ns(e), base, 2000);
      c_restart = cycle_at(restart);
      env.cycles(pass % 3);
      while (jmm_now() < e + 16) begin
        read_status(value, a);
        reads++;
        covered_step[a-e] = 1;
        status_expect(value, a, e, c_restart, mismatches);
      end
      wait_until(c_restart - 18 + pass % 3);
      while (jmm_now() < c_restart + 16) begin
        read_status(value, a);
        reads++;
        covered_restart[a-c_restart] = 1;
        status_expect(value, a, e, c_restart, mismatches);
      end
    end
    for (int k = -3; k < 14; k++)
      check(covered_step.exists(k), $sformatf("no GATE_STATUS read %0d cycles from e", k));
    for (int k = -14; k < 14; k++)
      check(covered_restart.exists(k), $sformatf("no GATE_STATUS read %0d cycles from c_e", k));
    $display("%s: %0d GATE_STATUS reads, %0d wrong", test_name, reads, mismatches);
    env.reg_write(JMM_REG_GATE_CTRL, 0);
  endtask

  function void status_expect(bit [31:0] value, longint a, longint e, longint c_restart,
                              ref int mismatches);
    bit expected;
    expected = a > e && a <= c_restart + 1;
    if (value[2] == expected && value[1] == 1 && value[0] == 0) return;
    mismatches++;
    if (mismatches <= 5)
      env.fail($sformatf(
               "%s: GATE_STATUS %08h read in cycle %0d, step in cycle e = %0d, restart entered in cycle c_e = %0d: bit 2 = %0d and bit 1 = 1 expected, bit 2 set from e + 1 to c_e + 1",
               test_name, value, a, e, c_restart, expected));
  endfunction

  // INCREMENT WRITE AND A TIMESTAMP
  // TIME_INCR_NS writes completing at a sweep of cycles around express
  // frames' SMD-E words. The model takes the new increment from w + 2, so a
  // timestamp taken in w + 1 uses the old one.
  task time_incr_write_cycle();
    int hits[int];
    int checked = 0;
    int lanes[8];
    if (!has_tsu) begin
      clock.timestamp_absent();
      return;
    end
    env.configure(8'hF0, 1, 0);
    clock.set_time(48'd7, 30'd999_999_000, 32'h0);
    for (int i = 0; i < 24; i++) begin
      jmm_frame stamped[$];
      jmm_frame f = env.make_frame(4 + i % 4, 64 + 4 * (i % 3), jmm_now() + 2);
      bit [7:0] increment = i % 2 == 0 ? 8'd3 : 8'd2;
      longint w;
      longint c;
      int waited = 0;
      f.ts_request = 1;
      env.send(f);
      while (f.accept_cycle < 0 && waited < 200) begin
        env.cycles(1);
        waited++;
      end
      check(f.accept_cycle >= 0, $sformatf("%s not taken", f.describe()));
      env.cycles(i % 8);
      env.reg_write(JMM_REG_TIME_INCR_NS, increment);
      w = apb.complete_cycle;
      clock.time_model.change_increment(w + 2, {24'd0, increment, JMM_INCR_FRAC_RESET});
      env.drain();
      c = f.wire_start_cycle + (f.wire_start_lane == 0 ? 0 : 1);
      hits[int'(c-w)]++;
      stamped.push_back(f);
      clock.read_timestamps(stamped, checked, lanes, 16);
    end
    env.reg_write(JMM_REG_TIME_INCR_NS, JMM_INCR_NS_RESET);
    clock.time_model.change_increment(apb.complete_cycle + 2,
                                      {24'd0, JMM_INCR_NS_RESET, JMM_INCR_FRAC_RESET});
    begin
      string text = "";
      foreach (hits[k]) text = {text, $sformatf(" %0d:%0d", k, hits[k])};
      $display("%s: %0d timestamps checked, SMD-E cycle less write cycle (count):%s", test_name,
               checked, text);
    end
    check(checked == 24, $sformatf("%0d of 24 timestamps checked", checked));
    check(hits.exists(1) && hits.exists(2), "no SMD-E word in cycle w + 1 and in cycle w + 2");
  endtask

  // RESPOND AND A PREEMPTABLE FRAME
  // An SMD-V from the partner, and a preemptable frame whose first beat is
  // presented at a sweep of cycles around the SMD-V's /T/ word. Order is free
  // for a first beat accepted from two cycles before that word (its header
  // could still be placed behind the respond) to 8 cycles after it, one cycle
  // wider on each side for the sampling of xgmii_rxd. Outside, the earlier
  // one goes first.
  task respond_order_window();
    jmm_partner partner = env.rx_env.partner;
    int in_window = 0;
    int respond_first = 0;
    int checked = 0;
    bit offsets[int];
    env.configure(8'hF0, 1, 0);
    env.use_partner(1);
    partner.answer_verify = 0;
    env.scoreboard.keep_packets = 1;
    for (int shift = -14; shift <= 16; shift++) begin
      jmm_frame f;
      longint t_word = -1;
      longint send_cycle;
      longint respond_start = -1;
      int responds_before = env.scoreboard.respond_packets.size();
      int relative;
      env.cycles(40);
      send_cycle = jmm_now();
      partner.send(partner.verify_packet(0));
      f = env.make_frame(shift % 4 < 0 ? -(shift % 4) : shift % 4, 200,
                         send_cycle + 12 + shift);
      env.send(f);
      for (int k = 0; k < 200 && t_word < 0; k++) begin
        env.cycles(1);
        for (int lane = 0; lane < 8; lane++)
          if (partner.xrx.c[lane] === 1'b1 && partner.xrx.d[8*lane+:8] === 8'hFD) t_word = jmm_now();
      end
      env.drain(20000, "respond traffic");
      env.cycles(40);
      check(t_word >= 0, "SMD-V /T/ not seen on xgmii_rxd");
      check(env.scoreboard.respond_packets.size() == responds_before + 1, $sformatf(
            "%0d SMD-R sent for one SMD-V",
            env.scoreboard.respond_packets.size() - responds_before));
      check(f.finished && f.wire_start_cycle >= 0, $sformatf("%s not sent", f.describe()));
      if (env.scoreboard.respond_packets.size() != responds_before + 1 || t_word < 0 ||
          f.accept_cycle < 0)
        continue;
      respond_start = env.scoreboard.respond_packets[$].start_cycle;
      relative = int'(f.accept_cycle - t_word);
      offsets[relative] = 1;
      checked++;
      if (respond_start < f.wire_start_cycle) respond_first++;
      if (relative >= -3 && relative <= 9) begin
        in_window++;
        continue;
      end
      if (relative < -3)
        check(f.wire_start_cycle < respond_start, $sformatf(
              "%s taken in cycle %0d, SMD-V /T/ in cycle %0d: SMD-R in cycle %0d before the frame's /S/ in cycle %0d",
              f.describe(), f.accept_cycle, t_word, respond_start, f.wire_start_cycle));
      else
        check(respond_start < f.wire_start_cycle, $sformatf(
              "%s taken in cycle %0d, SMD-V /T/ in cycle %0d: /S/ in cycle %0d before the SMD-R in cycle %0d",
              f.describe(), f.accept_cycle, t_word, f.wire_start_cycle, respond_start));
    end
    begin
      string text = "";
      foreach (offsets[k]) text = {text, $sformatf(" %0d", k)};
      $display("%s: %0d rounds, %0d in the free window, SMD-R first in %0d; first beat less /T/ word:%s",
               test_name, checked, in_window, respond_first, text);
    end
    // No first beat is taken while the SMD-R waits or is sent, so the later
    // offsets of the window are not reached.
    for (int k = -3; k <= 7; k++)
      check(offsets.exists(k), $sformatf("no first beat accepted %0d cycles from the /T/ word", k));
    check(offsets.exists(-5), "no first beat accepted before the free window");
    begin
      bit after = 0;
      foreach (offsets[k]) if (k > 9) after = 1;
      check(after, "no first beat accepted after the free window");
    end
    env.scoreboard.keep_packets = 0;
    partner.answer_verify = 1;
    env.use_partner(0);
  endtask
endclass
