class jmm_egress_tests;
  jmm_tx_env env;
  int        write_latency = -1;  // cycles from the call of a write to its completing cycle

  function new(jmm_tx_env env);
    this.env = env;
  endfunction

  static function bit has_test(string name);
    case (name)
      "tx_tkeep_mid_frame", "tx_port_gap_underrun", "class_express_switch",
      "max_frame_len_first_beat", "express_wait_two_smd_e", "express_wait_after_abort",
      "express_wait_after_link_drop", "express_wait_short_drop", "link_fault_short",
      "rx_max_frame_len_write", "start_after_error":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "tx_tkeep_mid_frame": tx_tkeep_mid_frame();
      "tx_port_gap_underrun": tx_port_gap_underrun();
      "class_express_switch": class_express_switch();
      "max_frame_len_first_beat": max_frame_len_first_beat();
      "express_wait_two_smd_e": express_wait_two_smd_e();
      "express_wait_after_abort": express_wait_after_abort();
      "express_wait_after_link_drop": express_wait_after_link_drop();
      "express_wait_short_drop": express_wait_short_drop();
      "link_fault_short": link_fault_short();
      "rx_max_frame_len_write": rx_max_frame_len_write();
      "start_after_error": start_after_error();
      default: env.fail($sformatf("no test named %s", name));
    endcase
    $display("EGRESS_TEST %s ended in cycle %0d", name, jmm_now());
  endtask

  function void check(bit condition, string text);
    if (!condition) env.fail(text);
  endfunction

  // WIRE RESULTS
  // Looked up among the kept packets by the cycle of the frame's /S/ word,
  // so these checks do not depend on the model.
  function int packet_index(longint start_cycle);
    foreach (env.scoreboard.packets[i])
    if (start_cycle >= 0 && env.scoreboard.packets[i].start_cycle == start_cycle) return i;
    return -1;
  endfunction

  function jmm_mpacket packet_of(jmm_frame f);
    int i = packet_index(f.wire_start_cycle);
    return i < 0 ? null : env.scoreboard.packets[i];
  endfunction

  function void expect_error_end(jmm_frame f, int octets, string what);
    jmm_mpacket p = packet_of(f);
    if (p == null) env.fail($sformatf("%s: %s not seen on the wire", what, f.describe()));
    else
      check(p.error_end && p.raw.size() == 7 + octets, $sformatf(
            "%s: %s sent as %s with %0d data octets, /E/ after %0d expected",
            what,
            f.describe(),
            p.describe(),
            p.raw.size() - 7,
            octets
            ));
  endfunction

  function void expect_whole(jmm_frame f, string what);
    jmm_mpacket p = packet_of(f);
    int octets = f.data.size() < WIRE_MIN_DATA_OCTETS ? WIRE_MIN_DATA_OCTETS : f.data.size();
    if (p == null) env.fail($sformatf("%s: %s not seen on the wire", what, f.describe()));
    else
      check(!p.error_end && p.body.size() == octets, $sformatf(
            "%s: %s sent as %s, whole frame of %0d octets expected",
            what,
            f.describe(),
            p.describe(),
            octets
            ));
  endfunction

  static function string signed_text(longint value);
    return value < 0 ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  task counter_read(bit [11:0] addr, output bit [31:0] value);
    env.reg_read(addr, value);
  endtask

  // TIMED WRITES
  // The model learns the completing cycle of each write, since the value is
  // in force from the next cycle.
  task set_class_express(bit [7:0] value);
    env.reg_write(JMM_REG_CLASS_EXPRESS, {24'h0, value});
    env.cfg.class_express_written(value, env.rx_env.apb.complete_cycle);
  endtask

  task set_max_frame(int value);
    env.reg_write(JMM_REG_MAX_FRAME_LEN, value);
    env.cfg.max_frame_written(value, env.rx_env.apb.complete_cycle);
  endtask

  task measure_write_latency();
    longint called;
    if (write_latency >= 0) return;
    env.cycles(1);
    called = jmm_now();
    env.reg_write(JMM_REG_MAX_FRAME_LEN, env.cfg.max_frame_octets);
    write_latency = int'(env.rx_env.apb.complete_cycle - called);
    $display("APB write completes %0d cycles after the call", write_latency);
  endtask

  task wait_until(longint cycle, string what);
    if (jmm_now() > cycle) env.fail($sformatf("%s: cycle %0d already passed", what, cycle));
    while (jmm_now() < cycle) env.cycles(1);
  endtask

  // MID-FRAME TKEEP
  // A bad frame and then a good one on the same class, which must come
  // through intact.
  task automatic keep_case(int cls, int length, int beat, bit [7:0] keep, int octets, string what);
    jmm_frame bad = env.make_frame(cls, length);
    bad.bad_keep_beat = beat;
    bad.bad_keep = keep;
    env.send(bad);
    env.send(env.make_frame(cls, 64 + $urandom_range(200, 0)));
    env.drain(20000, bad.describe());
    expect_error_end(bad, octets, $sformatf("%s, beat %0d tkeep %02h", what, beat + 1, keep));
  endtask

  task tx_tkeep_mid_frame();
    bit [7:0] values[6] = '{8'hE2, 8'h00, 8'h7F, 8'hFE, 8'h01, 8'hF7};
    bit [31:0] count_before;
    bit [31:0] count_after;
    int bad_frames = 0;
    env.scoreboard.keep_packets = 1;

    // Reported input: 200 octets on an express class, beat 6 with 0xE2
    env.configure(8'hFF, 0);
    env.counters_mark();
    counter_read(JMM_REG_CNT_TX_EXP_ERRORS, count_before);
    keep_case(3, 200, 5, 8'hE2, 40, "reported frame");
    counter_read(JMM_REG_CNT_TX_EXP_ERRORS, count_after);
    check(count_after - count_before == 1, $sformatf(
          "TX_EXP_ERRORS moved by %0d, 1 expected", count_after - count_before));
    bad_frames++;
    env.counters_check();

    // Every beat of a 200-octet frame, on both clients
    env.configure(8'hF0, 1);
    env.counters_mark();
    for (int beat = 0; beat < 25; beat++) begin
      for (int client = 0; client < 2; client++) begin
        keep_case(client ? 6 : 1, 200, beat, values[(beat+client)%6], 8 * beat, "every beat");
        bad_frames++;
      end
    end

    // A short last beat, where the mask is 0x1F
    keep_case(5, 197, 24, 8'hFF, 192, "short last beat");
    keep_case(2, 197, 24, 8'h0F, 192, "short last beat");
    bad_frames += 2;

    // Random lengths, beats and values
    for (int i = 0; i < 16; i++) begin
      int length = $urandom_range(1514, 9);
      int beat = $urandom_range((length + 7) / 8 - 1, 0);
      int last = (length + 7) / 8 - 1;
      bit [7:0] mask = beat < last ? 8'hFF : 8'((9'h1 << (length - 8 * last)) - 1);
      bit [7:0] keep;
      do keep = $urandom; while (keep == mask);
      keep_case($urandom_range(7, 0), length, beat, keep, 8 * beat, "random");
      bad_frames++;
    end

    // Over-length: a bad beat before beat N + 1 wins, at N + 1 or later the
    // over-length fault does (N = 189 for 1518)
    keep_case(6, 1600, 9, 8'hE2, 72, "over-length, beat before N + 1");
    keep_case(1, 1600, 9, 8'h3F, 72, "over-length, beat before N + 1");
    keep_case(6, 1600, 189, 8'h00, 1512, "over-length, beat N + 1");
    keep_case(1, 1600, 195, 8'h0F, 1512, "over-length, beat after N + 1");
    bad_frames += 4;

    env.counters_check();
    check(env.scoreboard.error_endings[0] + env.scoreboard.error_endings[1] == bad_frames,
          $sformatf(
          "%0d /E/ endings for %0d bad frames",
          env.scoreboard.error_endings[0] + env.scoreboard.error_endings[1],
          bad_frames
          ));
    env.scoreboard.keep_packets = 0;
  endtask

  // PORT GAP UNDERRUN
  // A gap counts only in a cycle where the port is ready, which the bridge
  // records. The gap stands in place of the beat it delays.
  task automatic gap_case(int cls, int length, int after_beat, int gap_cycles, string what,
                          output jmm_frame bad);
    bad = env.make_frame(cls, length);
    bad.gap_after_beat = after_beat;
    bad.gap_cycles = gap_cycles;
    env.send(bad);
    env.send(env.make_frame(cls, 64 + $urandom_range(200, 0)));
    env.drain(20000, bad.describe());
    if (bad.underrun_beats >= 0) begin
      int over_beat = (env.cfg.max_frame_octets - WIRE_CRC_OCTETS) / 8 + 1;
      int octets = length + WIRE_CRC_OCTETS > env.cfg.max_frame_octets &&
          bad.underrun_beats + 1 >= over_beat ? 8 * (over_beat - 1) : 8 * bad.underrun_beats;
      expect_error_end(bad, octets, $sformatf(
                       "%s, gap of %0d after beat %0d", what, gap_cycles, after_beat + 1));
    end else expect_whole(bad, $sformatf("%s, gap not seen by a ready port", what));
  endtask

  task tx_port_gap_underrun();
    int gap_beats[9] = '{0, 1, 2, 3, 4, 7, 15, 30, 36};
    bit [31:0] count_before;
    bit [31:0] value;
    int provoked = 0;
    int cases = 0;
    jmm_frame f;
    env.scoreboard.keep_packets = 1;

    // Reported input: beats 1 and 2, one cycle without tvalid, the rest
    env.configure(8'hFF, 0);
    env.counters_mark();
    counter_read(JMM_REG_CNT_TX_EXP_UNDERRUNS, count_before);
    gap_case(2, 300, 1, 1, "reported frame", f);
    check(f.underrun_beats == 2, $sformatf(
          "reported frame: gap cycle after beat 2 not seen with eg_tready high (%0d)",
          f.underrun_beats));
    expect_error_end(f, 16, "reported frame");
    counter_read(JMM_REG_CNT_TX_EXP_UNDERRUNS, value);
    check(value - count_before == 1, $sformatf(
          "TX_EXP_UNDERRUNS moved by %0d, 1 expected", value - count_before));
    env.counters_check();

    // Gaps after early and later beats, one to three cycles, both clients
    env.configure(8'hF0, 1);
    env.counters_mark();
    for (int client = 0; client < 2; client++) begin
      foreach (gap_beats[i]) begin
        gap_case(client ? 7 : 0, 300, gap_beats[i], 1 + (i + client) % 3, "sweep", f);
        cases++;
        if (f.underrun_beats >= 0) provoked++;
      end
    end

    // Random lengths and gap positions
    for (int i = 0; i < 12; i++) begin
      int length = $urandom_range(1514, 17);
      gap_case($urandom_range(7, 0), length, $urandom_range((length + 7) / 8 - 2, 0),
               $urandom_range(4, 1), "random", f);
      cases++;
      if (f.underrun_beats >= 0) provoked++;
    end

    // Over-length: a gap before beat N + 1 wins, a later one loses
    gap_case(5, 1600, 10, 1, "over-length, gap before N + 1", f);
    gap_case(2, 1600, 195, 1, "over-length, gap after N + 1", f);
    env.counters_check();
    $display("PORT_GAP %0d of %0d gaps met a ready port", provoked, cases);
    check(provoked * 2 >= cases, $sformatf(
          "only %0d of %0d gaps met a ready port", provoked, cases));
    env.scoreboard.keep_packets = 0;
  endtask

  // CLASS_EXPRESS CHANGE
  // A class 6 frame first valid at each offset around a write whose setup
  // phase is in cycle s. The frame must go whole to one client.
  task automatic switch_case(bit [7:0] from_map, bit [7:0] to_map, int offset, int length,
                             ref int clients[2]);
    jmm_frame f;
    longint s;
    set_class_express(from_map);
    env.cycles(20);
    s = jmm_now() + 20;
    f = env.make_frame(6, length, s + 1 + offset);
    env.send(f);
    wait_until(s - 1, "class map write");
    set_class_express(to_map);
    check(env.rx_env.apb.access_cycle == s + 1, $sformatf(
          "CLASS_EXPRESS write set up in cycle %0d, planned %0d", env.rx_env.apb.access_cycle - 1,
          s));
    env.drain(20000, $sformatf("class 6 frame at offset %0d of a write %02h to %02h", offset,
                               from_map, to_map));
    check(f.head_cycle == s + 1 + offset, $sformatf(
          "class 6 frame first valid in cycle %0d, planned %0d", f.head_cycle, s + 1 + offset));
    if (f.wire_start_cycle >= 0) clients[f.express]++;
    $display("CLASS_SWITCH %02h to %02h first valid s%s accepted s%s: %s client", from_map, to_map,
             signed_text(offset + 1), signed_text(f.accept_cycle - s),
             f.express ? "express" : "preemptable");
  endtask

  task class_express_switch();
    bit [7:0] maps[4] = '{8'hBF, 8'hFF, 8'h3F, 8'hCF};
    int clients[2];
    bit stop = 0;
    int writes = 0;
    longint clock;
    env.configure(8'hBF, 1);
    env.counters_mark();

    // Each offset in both directions
    for (int direction = 0; direction < 2; direction++) begin
      clients = '{0, 0};
      for (int offset = -12; offset <= 12; offset++)
        switch_case(direction ? 8'hFF : 8'hBF, direction ? 8'hBF : 8'hFF, offset,
                    $urandom_range(300, 55), clients);
      check(clients[0] > 0 && clients[1] > 0, $sformatf(
            "direction %0d: %0d express and %0d preemptable frames, both clients expected",
            direction, clients[1], clients[0]));
    end
    env.counters_check();

    // Random traffic on the upper classes while the map changes. Which
    // frames wait is unclear around a change, so the start order and cut
    // timing checks are off here.
    env.cfg.hold_possible = 1;
    env.counters_mark();
    clock = jmm_now() + 10;
    for (int i = 0; i < 400; i++) begin
      jmm_frame f = env.make_frame($urandom_range(7, 4), $urandom_range(300, 55));
      clock += $urandom_range(3, 0) == 0 ? $urandom_range(60, 0) : 0;
      f.arrival_cycle = clock;
      env.send(f);
    end
    fork
      begin
        while (!stop) begin
          env.cycles($urandom_range(40, 6));
          if (!stop) begin
            set_class_express(maps[$urandom_range(3, 0)]);
            writes++;
          end
        end
      end
    join_none
    while (env.bridge.pending() > 0) env.cycles(1);
    stop = 1;
    env.cycles(60);
    env.drain(40000, "random traffic with class map changes");
    set_class_express(8'hBF);
    env.cycles(4);
    env.counters_check();
    $display("CLASS_SWITCH random traffic: %0d map writes, %0d frames in all left to either client",
             writes, env.model.either_frames);
    check(writes >= 20, $sformatf("only %0d map writes during random traffic", writes));
    env.cfg.hold_possible = 0;
  endtask

  // MAX_FRAME_LEN AT THE FIRST BEAT
  // A 1200-octet class 1 frame, with or without a class 7 frame presented
  // one cycle later so that its header waits. The write completes k cycles
  // after the cycle of the first beat, and the value in force in that cycle
  // judges the frame.
  task automatic first_beat_case(int from_value, int to_value, bit behind, int lead, int k,
                                 ref bit seen[int]);
    jmm_frame f;
    longint t;
    longint complete;
    int judged;
    string what;
    set_max_frame(from_value);
    env.cycles(20);
    t = jmm_now() + 20;
    f = env.make_frame(1, 1200, t);
    env.send(f);
    if (behind) env.send(env.make_frame(7, $urandom_range(400, 200), t + 1));
    wait_until(t + lead + k - write_latency, "MAX_FRAME_LEN write");
    set_max_frame(to_value);
    complete = env.rx_env.apb.complete_cycle;
    env.drain(20000, "class 1 frame around a MAX_FRAME_LEN write");
    seen[int'(complete-f.accept_cycle)] = 1;
    judged = complete + 1 <= f.accept_cycle ? to_value : from_value;
    what = $sformatf(
        "MAX_FRAME_LEN %0d to %0d completing %0d cycles after the first beat%s",
        from_value,
        to_value,
        complete - f.accept_cycle,
        behind ? ", header behind an express frame" : ""
    );
    if (1200 + WIRE_CRC_OCTETS > judged)
      expect_error_end(f, 8 * ((judged - WIRE_CRC_OCTETS) / 8), what);
    else expect_whole(f, what);
  endtask

  // The partner takes the wire, because looped back the frames would meet
  // the receive over-length check with the value after the write.
  task max_frame_len_first_beat();
    int lead[2];
    env.scoreboard.keep_packets = 1;
    env.configure(8'h80, 0);
    env.use_partner(1);
    measure_write_latency();

    // Cycles from the head to the first beat, alone and with the class 7 frame
    for (int behind = 0; behind < 2; behind++) begin
      jmm_frame f = env.make_frame(1, 1200, jmm_now() + 10);
      env.send(f);
      if (behind) env.send(env.make_frame(7, 300, jmm_now() + 11));
      env.drain();
      lead[behind] = int'(f.accept_cycle - f.head_cycle);
    end

    env.counters_mark();
    for (int direction = 0; direction < 2; direction++) begin
      for (int behind = 0; behind < 2; behind++) begin
        bit seen[int];
        for (int k = -3; k <= 3; k++)
          first_beat_case(direction ? 1000 : 1518, direction ? 1518 : 1000, behind, lead[behind], k,
                          seen);
        for (int k = -3; k <= 3; k++)
          check(seen.exists(k), $sformatf(
                "direction %0d%s: no write completed %0d cycles after the first beat", direction,
                behind ? " behind" : "", k));
      end
    end
    set_max_frame(JMM_MAX_FRAME_LEN_RESET);
    env.cycles(4);
    env.counters_check();
    env.scoreboard.keep_packets = 0;
  endtask

  // EXPRESS WAIT BEHIND SMD-E FRAMES
  // Preemption inactive. A class 0 frame, a long class 3 frame 10 cycles
  // later and a short express frame that arrives while the class 3 frame is
  // on the wire. The express frame follows it with the gap rule alone.
  task express_wait_two_smd_e();
    int first_lengths[3] = '{287, 200, 420};
    int delays[6] = '{165, 120, 140, 150, 180, 200};
    env.scoreboard.keep_packets = 1;
    env.configure(8'hC0, 0);
    env.counters_mark();
    foreach (first_lengths[i]) begin
      foreach (delays[j]) begin
        longint t = jmm_now() + 10;
        jmm_frame first = env.make_frame(0, first_lengths[i], t);
        jmm_frame second = env.make_frame(3, 1309, t + 10);
        jmm_frame express = env.make_frame(7, 66, t + delays[j]);
        jmm_mpacket p;
        env.send(first);
        env.send(second);
        env.send(express);
        env.drain(20000, "two SMD-E frames and an express frame");
        check(first.wire_start_cycle < second.wire_start_cycle &&
                second.wire_start_cycle < express.wire_start_cycle, $sformatf(
              "wire order: class 0 at %0d, class 3 at %0d, class 7 at %0d",
              first.wire_start_cycle,
              second.wire_start_cycle,
              express.wire_start_cycle
              ));
        p = packet_of(express);
        if (p != null && express.head_cycle + 12 < second.end_cycle)
          check(p.gap_before <= 15, $sformatf(
                "express frame waiting since %0d started %0d octets after the class 3 frame",
                express.head_cycle, p.gap_before));
      end
    end
    env.counters_check();
    env.scoreboard.keep_packets = 0;
  endtask

  // EXPRESS WAIT AFTER AN ABORTED EXPRESS FRAME
  // A 1500-octet express frame with an underrun gap, and a second express
  // frame that waits while the first is drained. Its wait counts from the
  // cycle after the first frame's tlast beat.
  task express_wait_after_abort();
    int gap_beats[4] = '{0, 1, 2, 4};
    int delays[3] = '{30, 10, 60};
    env.scoreboard.keep_packets = 1;
    env.configure(8'hF0, 1);
    env.cfg.check_wait_bound = 1;
    env.counters_mark();
    foreach (gap_beats[i]) begin
      foreach (delays[j]) begin
        for (int same = 0; same < 2; same++) begin
          longint t = jmm_now() + 10;
          jmm_frame first = env.make_frame(6, 1500, t);
          jmm_frame second = env.make_frame(same ? 6 : 5, $urandom_range(300, 60), t + delays[j]);
          longint from_cycle;
          first.gap_after_beat = gap_beats[i];
          first.gap_cycles = 1;
          env.send(first);
          env.send(second);
          env.drain(20000, "express frame after an aborted one");
          if (first.underrun_beats >= 0)
            expect_error_end(first, 8 * first.underrun_beats, "aborted express frame");
          else env.fail($sformatf("gap after beat %0d not seen by a ready port", gap_beats[i] + 1));
          expect_whole(second, "express frame after an aborted one");
          from_cycle = second.head_cycle > first.last_cycle + 1 ? second.head_cycle :
              first.last_cycle + 1;
          $display("EXPRESS_AFTER_ABORT gap after beat %0d, second frame %0d cycles later%s: wait %0d",
                   gap_beats[i] + 1, delays[j], same ? " on the same class" : "",
                   second.wire_start_cycle - from_cycle);
        end
      end
    end
    env.counters_check();
    check(env.scoreboard.wait_checker.violations == 0, "express wait over the bound");
    env.cfg.check_wait_bound = 0;
    env.scoreboard.keep_packets = 0;
  endtask

  // EXPRESS WAIT AFTER A DROP AT LINK DOWN
  // Express frame A is on the wire when a local fault takes the link down.
  // Express frame B is taken after A's tlast beat and before A's /T/, with
  // the link down, so it is drained and counted as a drop. C is presented
  // once the link is up and waits for B's drain. B's drop is decided before
  // A's /T/, and C's wait counts from the cycle after B's tlast beat, not
  // from A's /T/. Cycles are counted from the end of reset, the first cycle
  // after it being cycle 1.
  task express_wait_after_link_drop();
    jmm_partner partner = env.rx_env.partner;
    longint base = env.reset_end_cycle - 1;
    jmm_frame a = env.make_frame(4, 1500, base + 31);
    jmm_frame b = env.make_frame(5, 1500, base + 183);
    jmm_frame c = env.make_frame(6, 78, base + 259);
    longint fault_first = base + 125;  // first of 60 fault words
    longint down_word = -1;
    longint up_word = -1;
    longint down_by;
    longint up_from;
    longint a_term;
    longint c_from;
    longint c_wait;
    bit [31:0] drops_before, drops_after;
    bit [31:0] frames_before, frames_after;

    env.send(a);
    env.send(b);
    env.send(c);

    // Partner on the receive side, so that our remote fault words are not
    // looped back as a fault of their own.
    partner.mode = jmm_partner::PARTNER;
    env.cfg.loopback = 0;
    env.scoreboard.keep_packets = 1;
    env.cfg.check_wait_bound = 1;
    env.reg_write(JMM_REG_CLASS_EXPRESS, 32'hF0);
    env.reg_write(JMM_REG_MM_CTRL, 32'h0);
    env.cfg.class_express = 8'hF0;
    env.cfg.preempt_active = 0;
    env.cfg.add_frag_size = 0;
    check(env.rx_env.apb.complete_cycle < a.arrival_cycle, $sformatf(
          "set-up writes completed in cycle %0d, A is presented in cycle %0d",
          env.rx_env.apb.complete_cycle - base, a.arrival_cycle - base));
    env.counters_mark();
    counter_read(JMM_REG_CNT_TX_EXP_DROPS, drops_before);
    counter_read(JMM_REG_CNT_TX_EXP_FRAMES, frames_before);

    local_fault_at(fault_first, 60);
    for (int waited = 0; waited < 400 && down_word < 0; waited++) begin
      env.cycles(1);
      if (!env.cfg.link_up) down_word = env.model.link_change_cycle;
    end
    for (int waited = 0; waited < 400 && down_word >= 0 && up_word < 0; waited++) begin
      env.cycles(1);
      if (env.cfg.link_up) up_word = env.model.link_change_cycle;
    end
    env.drain(20000, "express frames around a link drop");

    // The case: fault state from word 126 to word 248, B's header due while
    // both levels surely show it, C presented with the link surely up.
    down_by = down_word + 4;
    up_from = up_word + 1;
    check(a.head_cycle == base + 31 && b.head_cycle == base + 183 && c.head_cycle == base + 259,
          $sformatf("A, B and C presented in cycles %0d, %0d and %0d, planned 31, 183 and 259",
                    a.head_cycle - base, b.head_cycle - base, c.head_cycle - base));
    check(down_word == base + 126 && up_word == base + 248, $sformatf(
          "fault state rose with word %0d and cleared with word %0d, 126 and 248 planned",
          down_word - base, up_word - base));
    check(b.accept_cycle >= 0 && b.accept_cycle + 2 >= down_by && b.accept_cycle + 2 < up_from &&
          b.accept_cycle < a.end_cycle, $sformatf(
          "B's first beat in cycle %0d: its header is due with the link down (cycles %0d to %0d) and before A's /T/ word in cycle %0d",
          b.accept_cycle - base, down_by - base, up_from - 1 - base, a.end_cycle - base));
    check(c.head_cycle > up_word + 4, $sformatf(
          "C presented in cycle %0d, the link is up from cycle %0d at the latest",
          c.head_cycle - base, up_word + 4 - base));

    // A on an idle link: first beat 2 cycles and /S/ L_idle = 8 cycles after
    // its head, /T/ after 8 header, 1500 data and 4 FCS octets, so 189 words
    // after a lane 0 /S/. The link goes down while it is on the wire.
    a_term = a.wire_start_cycle + (8 + 1500 + WIRE_CRC_OCTETS) / 8;
    expect_whole(a, "A, on the wire when the link went down");
    check(a.accept_cycle == a.head_cycle + 2 && a.wire_start_cycle == a.head_cycle + 8 &&
          a.wire_start_lane == 0, $sformatf(
          "A presented in cycle %0d: first beat in cycle %0d and /S/ in lane %0d of cycle %0d, cycles %0d and %0d in lane 0 expected",
          a.head_cycle - base, a.accept_cycle - base, a.wire_start_lane,
          a.wire_start_cycle - base, a.head_cycle + 2 - base, a.head_cycle + 8 - base));
    check(a.end_cycle == a_term, $sformatf(
          "A's /T/ word in cycle %0d, %0d expected", a.end_cycle - base, a_term - base));

    // B dropped: nothing on the wire, its 188 beats drained at line rate,
    // one count in TX_EXP_DROPS
    check(b.wire_start_cycle < 0 && b.mpackets == 0, $sformatf(
          "B sent on the wire in cycle %0d though its header was due with the link down",
          b.wire_start_cycle - base));
    check(b.last_cycle == b.accept_cycle + 187, $sformatf(
          "B's tlast beat in cycle %0d, first beat in cycle %0d: 188 beats at line rate expected",
          b.last_cycle - base, b.accept_cycle - base));
    counter_read(JMM_REG_CNT_TX_EXP_DROPS, drops_after);
    counter_read(JMM_REG_CNT_TX_EXP_FRAMES, frames_after);
    check(drops_after - drops_before == 1, $sformatf(
          "TX_EXP_DROPS moved by %0d, 1 expected for B", drops_after - drops_before));
    check(frames_after - frames_before == 2, $sformatf(
          "TX_EXP_FRAMES moved by %0d, 2 expected for A and C", frames_after - frames_before));
    env.counters_check();

    // C: taken after B's tlast beat, sent whole, and its /S/ within the worst
    // case of the design from the later of its head and instant (b)
    expect_whole(c, "C, after the dropped frame");
    check(c.accept_cycle > b.last_cycle, $sformatf(
          "C's first beat in cycle %0d, B's tlast beat in cycle %0d", c.accept_cycle - base,
          b.last_cycle - base));
    c_from = c.head_cycle > b.last_cycle + 1 ? c.head_cycle : b.last_cycle + 1;
    c_wait = c.wire_start_cycle - c_from;
    check(c.wire_start_cycle >= 0 && c_wait <= jmm_wait_checker::bound_cycles(0), $sformatf(
          "C's /S/ in cycle %0d, %0d cycles after its instant (b) in cycle %0d, bound %0d",
          c.wire_start_cycle - base, c_wait, c_from - base, jmm_wait_checker::bound_cycles(0)));
    check(env.scoreboard.wait_checker.violations == 0, "express wait over the bound");
    $display(
        "EXPRESS_AFTER_LINK_DROP A first beat %0d /S/ %0d /T/ %0d tlast %0d, link down %0d to %0d, B first beat %0d tlast %0d, C /S/ %0d, instant (b) %0d, wait %0d",
        a.accept_cycle - base, a.wire_start_cycle - base, a.end_cycle - base, a.last_cycle - base,
        down_word - base, up_word - base, b.accept_cycle - base, b.last_cycle - base,
        c.wire_start_cycle - base, c_from - base, c_wait);
    env.cfg.check_wait_bound = 0;
    env.scoreboard.keep_packets = 0;
  endtask

  // LINK EDGES
  // Words on xgmii_rxd that raised and cleared the fault state, as the
  // testbench's detector saw them. The merge follows each edge 1 to 4 cycles
  // after its word.
  longint link_down_words[$];
  longint link_up_words[$];
  bit     link_watching;

  task watch_link();
    link_watching = 1;
    fork
      begin
        bit up;
        up = env.cfg.link_up;
        while (link_watching) begin
          env.cycles(1);
          if (env.cfg.link_up != up) begin
            up = env.cfg.link_up;
            if (up) link_up_words.push_back(env.model.link_change_cycle);
            else link_down_words.push_back(env.model.link_change_cycle);
          end
        end
      end
    join_none
  endtask

  function bit link_surely_up(longint first, longint last);
    foreach (link_down_words[i])
    if (last > link_down_words[i] && (i >= link_up_words.size() || first < link_up_words[i] + 4))
      return 0;
    return 1;
  endfunction

  function bit link_surely_down(longint cycle);
    foreach (link_down_words[i])
    if (cycle >= link_down_words[i] + 4 && (i >= link_up_words.size() || cycle <= link_up_words[i]))
      return 1;
    return 0;
  endfunction

  // Fault words in both halves from first_word on, queued half a cycle
  // before the edge at which the partner drives the first of them
  task local_fault_at(longint first_word, int words);
    wait_until(first_word - 2, "local fault");
    #(JMM_CLOCK_PERIOD_NS / 2);
    env.rx_env.partner.send(env.rx_env.partner.fault(0, 2 * words));
  endtask

  // EXPRESS FRAMES AROUND LINK DROPS
  // The express-client frames in the order their first beats were taken.
  // The header of each is due two cycles after its first beat. A frame due
  // with the link surely down must be drained at line rate and counted as
  // a drop, and one due with the link surely up must be sent whole. The
  // wait of a sent frame runs from the later of its head and instant (b)
  // of the frame taken before it. It is held against the worst case of the
  // design when the link was surely up from that instant to the /S/ and no
  // preemptable frame sent with SMD-E was on the wire. A frame whose first
  // beat was taken with the link down is allowed 3 cycles more than the 7
  // from first beat to /S/ instead.
  int     express_dropped;
  int     express_sent;
  int     express_either;  // header due next to a link edge
  int     waits_judged;
  int     taken_while_down;  // sent, first beat taken with the link down
  int     waits_skipped;
  longint longest_wait;
  int     drops_before_end;  // taken while the frame before was on the wire
  int     drains_before_end;  // and drained before that frame's /T/ word

  function void check_express_frames(jmm_frame frames[$], int add_frag_size);
    jmm_frame express[$];
    jmm_frame smd_e[$];
    jmm_frame previous;
    foreach (frames[i]) begin
      jmm_mpacket p;
      if (frames[i].accept_cycle < 0) continue;
      if (frames[i].express) express.push_back(frames[i]);
      else begin
        p = packet_of(frames[i]);
        if (p != null && p.kind == jmm_mpacket::KIND_EXPRESS) smd_e.push_back(frames[i]);
      end
    end
    express.sort(x) with (x.accept_cycle);

    foreach (express[i]) begin
      jmm_frame f = express[i];
      longint due = f.accept_cycle + 2;
      bit sent = f.wire_start_cycle >= 0;
      string what = $sformatf("express %s taken in cycle %0d", f.describe(), f.accept_cycle);

      // Fate
      if (link_surely_down(due))
        check(!sent, $sformatf("%s: sent, its header was due with the link down", what));
      else if (link_surely_up(due, due))
        check(sent, $sformatf("%s: dropped, its header was due with the link up", what));
      else express_either++;
      if (sent) begin
        express_sent++;
        expect_whole(f, what);
      end else begin
        express_dropped++;
        check(f.last_cycle == f.accept_cycle + f.beats() - 1, $sformatf(
              "%s: dropped, tlast beat in cycle %0d, %0d beats at line rate expected", what,
              f.last_cycle, f.beats()));
        if (previous != null && previous.wire_start_cycle >= 0 &&
            f.accept_cycle < previous.end_cycle) begin
          drops_before_end++;
          if (f.last_cycle < previous.end_cycle) drains_before_end++;
        end
      end

      // Wait
      if (sent) begin
        longint from_cycle = f.head_cycle;
        longint wait_cycles;
        if (previous != null) begin
          jmm_mpacket p = packet_of(previous);
          longint instant_b = p == null || p.error_end ? previous.last_cycle + 1 :
              previous.end_cycle + 1;
          if (instant_b > from_cycle) from_cycle = instant_b;
        end
        wait_cycles = f.wire_start_cycle - from_cycle;
        if (link_surely_up(from_cycle, f.wire_start_cycle) &&
            !smd_e_between(smd_e, from_cycle, f.wire_start_cycle)) begin
          waits_judged++;
          if (wait_cycles > longest_wait) longest_wait = wait_cycles;
          check(wait_cycles <= jmm_wait_checker::bound_cycles(add_frag_size), $sformatf(
                "%s: /S/ in cycle %0d, %0d cycles after its instant in cycle %0d, bound %0d", what,
                f.wire_start_cycle, wait_cycles, from_cycle,
                jmm_wait_checker::bound_cycles(add_frag_size)));
        end else if (!link_surely_up(f.accept_cycle, f.accept_cycle)) begin
          taken_while_down++;
          check(f.wire_start_cycle - f.accept_cycle <= 7 + 3, $sformatf(
                "%s with the link down: /S/ in cycle %0d, 10 cycles after the first beat at the latest",
                what, f.wire_start_cycle));
        end else waits_skipped++;
      end
      previous = f;
    end
  endfunction

  static function bit smd_e_between(jmm_frame smd_e[$], longint first, longint last);
    foreach (smd_e[i])
    if (smd_e[i].wire_start_cycle <= last && smd_e[i].end_cycle >= first) return 1;
    return 0;
  endfunction

  // EXPRESS WAIT AFTER A SHORT DROP
  // The input of the test above with B cut to 32 octets. B is taken after
  // A's tlast beat with the link down and drained in 4 beats, so its drop
  // is counted before A's /T/ word is on the wire, and C's wait counts from
  // the cycle after B's tlast beat. Eight express frames on an idle link
  // follow, then a second local fault from cycle 1898 meets six express
  // frames presented 5 cycles apart from cycle 1890, and several of these
  // are dropped in a row.
  task express_wait_short_drop();
    longint base = env.reset_end_cycle - 1;
    jmm_frame a = env.make_frame(4, 1500, base + 31);
    jmm_frame b = env.make_frame(5, 32, base + 183);
    jmm_frame c = env.make_frame(6, 78, base + 259);
    jmm_frame frames[$] = '{a, b, c};
    jmm_frame burst[$];
    longint planned_edges[4] = '{126, 248, 1899, 2021};
    longint c_from;
    int burst_drops = 0;
    bit [31:0] drops_before, drops_after;
    bit [31:0] frames_before, frames_after;

    for (int i = 0; i < 8; i++)
      frames.push_back(env.make_frame(4 + i % 4, 200, base + 700 + 150 * i));
    for (int i = 0; i < 6; i++) begin
      burst.push_back(env.make_frame(4 + i % 4, 300, base + 1890 + 5 * i));
      frames.push_back(burst[i]);
    end
    foreach (frames[i]) env.send(frames[i]);

    // Partner on the receive side, so that our remote fault words are not
    // looped back as a fault of their own.
    env.rx_env.partner.mode = jmm_partner::PARTNER;
    env.cfg.loopback = 0;
    env.scoreboard.keep_packets = 1;
    env.cfg.check_wait_bound = 1;
    env.reg_write(JMM_REG_CLASS_EXPRESS, 32'hF0);
    env.reg_write(JMM_REG_MM_CTRL, 32'h0);
    env.cfg.class_express = 8'hF0;
    env.cfg.preempt_active = 0;
    env.cfg.add_frag_size = 0;
    check(env.rx_env.apb.complete_cycle < a.arrival_cycle, $sformatf(
          "set-up writes completed in cycle %0d, A is presented in cycle %0d",
          env.rx_env.apb.complete_cycle - base, a.arrival_cycle - base));
    watch_link();
    env.counters_mark();
    counter_read(JMM_REG_CNT_TX_EXP_DROPS, drops_before);
    counter_read(JMM_REG_CNT_TX_EXP_FRAMES, frames_before);

    // Two faults of 60 words. Waits next to the second one are judged
    // below with the link state, so the testbench's wait checker stops
    // holding waits against the bound when the six frames arrive.
    local_fault_at(base + 125, 60);
    wait_until(base + 1890, "frames of the second fault");
    env.cfg.check_wait_bound = 0;
    local_fault_at(base + 1898, 60);
    env.drain(20000, "express frames around two link drops");
    link_watching = 0;

    // The case: both faults seen as planned, B's header due with the link
    // surely down and its tlast beat taken before A's /T/ word
    check(a.head_cycle == base + 31 && b.head_cycle == base + 183 && c.head_cycle == base + 259 &&
          burst[0].head_cycle == base + 1890, $sformatf(
          "A, B, C and the first frame of the second fault presented in cycles %0d, %0d, %0d and %0d, planned 31, 183, 259 and 1890",
          a.head_cycle - base, b.head_cycle - base, c.head_cycle - base,
          burst[0].head_cycle - base));
    check(link_down_words.size() == 2 && link_up_words.size() == 2, $sformatf(
          "%0d fault state rises and %0d clears, 2 of each planned", link_down_words.size(),
          link_up_words.size()));
    for (int i = 0; i < 2 && i < link_down_words.size() && i < link_up_words.size(); i++)
      check(link_down_words[i] == base + planned_edges[2*i] &&
            link_up_words[i] == base + planned_edges[2*i+1], $sformatf(
            "fault state rose with word %0d and cleared with word %0d, %0d and %0d planned",
            link_down_words[i] - base, link_up_words[i] - base, planned_edges[2*i],
            planned_edges[2*i+1]));
    check(b.accept_cycle > a.last_cycle && link_surely_down(b.accept_cycle + 2), $sformatf(
          "B's first beat in cycle %0d, after A's tlast beat in cycle %0d and with the link surely down two cycles later",
          b.accept_cycle - base, a.last_cycle - base));
    check(b.last_cycle >= 0 && b.last_cycle < a.end_cycle, $sformatf(
          "B's tlast beat in cycle %0d, before A's /T/ word in cycle %0d", b.last_cycle - base,
          a.end_cycle - base));

    // A whole, B drained in 4 beats, C after B's tlast beat. C's wait runs
    // from B's tlast beat, not from A's /T/.
    expect_whole(a, "A, on the wire when the link went down");
    check(a.end_cycle == a.wire_start_cycle + (8 + 1500 + WIRE_CRC_OCTETS) / 8, $sformatf(
          "A's /S/ in cycle %0d and /T/ in cycle %0d, 189 words apart expected",
          a.wire_start_cycle - base, a.end_cycle - base));
    check(b.wire_start_cycle < 0 && b.last_cycle == b.accept_cycle + 3, $sformatf(
          "B: /S/ in cycle %0d, first beat in %0d and tlast beat in %0d, drained in 4 beats expected",
          b.wire_start_cycle - base, b.accept_cycle - base, b.last_cycle - base));
    expect_whole(c, "C, after the dropped frame");
    check(c.accept_cycle > b.last_cycle, $sformatf(
          "C's first beat in cycle %0d, B's tlast beat in cycle %0d", c.accept_cycle - base,
          b.last_cycle - base));
    c_from = c.head_cycle > b.last_cycle + 1 ? c.head_cycle : b.last_cycle + 1;

    // Every frame, its fate and wait, and the counters from the same count
    check_express_frames(frames, 0);
    foreach (burst[i]) if (burst[i].wire_start_cycle < 0) burst_drops++;
    check(burst_drops >= 3, $sformatf(
          "%0d of the six frames dropped at the second fault, 3 or more planned", burst_drops));
    check(express_either == 0 && waits_skipped == 0, $sformatf(
          "%0d headers due next to a link edge and %0d waits not judged, none planned",
          express_either, waits_skipped));
    counter_read(JMM_REG_CNT_TX_EXP_DROPS, drops_after);
    counter_read(JMM_REG_CNT_TX_EXP_FRAMES, frames_after);
    check(drops_after - drops_before == express_dropped, $sformatf(
          "TX_EXP_DROPS moved by %0d, %0d frames dropped", drops_after - drops_before,
          express_dropped));
    check(frames_after - frames_before == express_sent, $sformatf(
          "TX_EXP_FRAMES moved by %0d, %0d frames sent", frames_after - frames_before,
          express_sent));
    env.counters_check();
    check(env.scoreboard.wait_checker.violations == 0, "express wait over the bound");

    $display(
        "EXPRESS_SHORT_DROP A /S/ %0d /T/ %0d tlast %0d, B first beat %0d tlast %0d, C head %0d /S/ %0d from %0d",
        a.wire_start_cycle - base, a.end_cycle - base, a.last_cycle - base,
        b.accept_cycle - base, b.last_cycle - base, c.head_cycle - base,
        c.wire_start_cycle - base, c_from - base);
    $display(
        "EXPRESS_SHORT_DROP %0d sent, %0d dropped (%0d at the second fault), waits %0d judged up to %0d cycles, %0d taken with the link down",
        express_sent, express_dropped, burst_drops, waits_judged, longest_wait,
        taken_while_down);
    foreach (burst[i])
      $display(
          "EXPRESS_SHORT_DROP second fault frame %0d class %0d: head %0d first beat %0d tlast %0d /S/ %0d",
          i, burst[i].cls, burst[i].head_cycle - base, burst[i].accept_cycle - base,
          burst[i].last_cycle - base,
          burst[i].wire_start_cycle < 0 ? -1 : burst[i].wire_start_cycle - base);
    env.scoreboard.keep_packets = 0;
  endtask

  // SHORT LINK FAULTS
  // Random traffic in rounds of 16 frames, the upper four classes express
  // and preemption active with verification disabled. Every round is met by
  // a local fault of 8 to 40 ordered sets, which keeps the link down for
  // less than 90 words, so express frames are dropped next to frames still
  // on the wire. Frames arrive faster than the wire takes them, so every
  // fault meets a queue of express frames. Preemptable frames mostly wait
  // for that queue to empty, and few cuts are made.
  task link_fault_short();
    jmm_frame frames[$];
    bit [31:0] drops_before, drops_after;
    bit [31:0] frames_before, frames_after;
    env.configure(8'hF0, 1);
    env.rx_env.partner.mode = jmm_partner::PARTNER;
    env.cfg.loopback = 0;
    env.scoreboard.keep_packets = 1;
    env.cycles(50);
    watch_link();
    env.counters_mark();
    counter_read(JMM_REG_CNT_TX_EXP_DROPS, drops_before);
    counter_read(JMM_REG_CNT_TX_EXP_FRAMES, frames_before);

    for (int round = 0; round < 24; round++) begin
      longint clock = jmm_now();
      int waited = 0;
      for (int i = 0; i < 16; i++) begin
        jmm_frame f = env.make_frame(round % 2 ? $urandom_range(7, 4) : $urandom_range(7, 0),
                                     $urandom_range(1514, 1));
        clock += $urandom_range(40, 0);
        f.arrival_cycle = clock;
        env.send(f);
        frames.push_back(f);
      end
      env.cycles($urandom_range(300, 20));
      env.rx_env.partner.send(env.rx_env.partner.fault(0, $urandom_range(40, 8)));
      while (env.cfg.link_up && waited < 400) begin
        env.cycles(1);
        waited++;
      end
      check(!env.cfg.link_up, $sformatf("round %0d: local fault not seen", round));
      while (!env.cfg.link_up && waited < 2000) begin
        env.cycles(1);
        waited++;
      end
      check(env.cfg.link_up, $sformatf("round %0d: local fault did not clear", round));
      env.cycles($urandom_range(200, 0));
    end
    env.drain();
    link_watching = 0;

    check_express_frames(frames, 0);
    counter_read(JMM_REG_CNT_TX_EXP_DROPS, drops_after);
    counter_read(JMM_REG_CNT_TX_EXP_FRAMES, frames_after);
    check(drops_after - drops_before == express_dropped, $sformatf(
          "TX_EXP_DROPS moved by %0d, %0d frames dropped", drops_after - drops_before,
          express_dropped));
    check(frames_after - frames_before == express_sent, $sformatf(
          "TX_EXP_FRAMES moved by %0d, %0d frames sent", frames_after - frames_before,
          express_sent));
    env.counters_check();
    $display(
        "LINK_FAULT_SHORT %0d faults, express %0d sent and %0d dropped, %0d due next to a link edge, %0d drops taken before the /T/ of the frame ahead and %0d drained before it, waits %0d judged up to %0d cycles, %0d taken with the link down, %0d not judged",
        link_down_words.size(), express_sent, express_dropped, express_either,
        drops_before_end, drains_before_end, waits_judged, longest_wait, taken_while_down,
        waits_skipped);
    check(drops_before_end > 0 && waits_judged > 0, $sformatf(
          "%0d express frames dropped while the frame ahead was on the wire and %0d waits judged",
          drops_before_end, waits_judged));
    env.scoreboard.keep_packets = 0;
  endtask

  // RECEIVE OVER-LENGTH AROUND A MAX_FRAME_LEN WRITE
  // An 800-octet frame (796 data octets and FCS) with MAX_FRAME_LEN 700,
  // and a write of 1518 completing d cycles after the cycle of the frame's
  // /T/ word on xgmii_rxd. The value of the third cycle after that word
  // judges the frame. The /T/ word is 51 words after the /S/ of the final
  // mPacket of 396 octets, and 101 words after the /S/ of an express frame,
  // in either start lane.
  task automatic rx_case(bit express, int d, ref int good_seen, ref int bad_seen);
    jmm_partner partner = env.rx_env.partner;
    jmm_model_rx model = env.rx_env.model_rx;
    bit [11:0] frames_addr = express ? JMM_REG_CNT_RX_EXP_FRAMES : JMM_REG_CNT_RX_PRE_FRAMES;
    bit [11:0] errors_addr = express ? JMM_REG_CNT_RX_EXP_ERRORS : JMM_REG_CNT_RX_PRE_ERRORS;
    bit [31:0] frames_before, errors_before, frames_after, errors_after;
    int starts = 0;
    longint start_word = -1;
    longint end_word = -1;
    longint planned;
    longint term_seen = -1;
    bit good;
    bit [31:0] value;

    env.reg_write(JMM_REG_MAX_FRAME_LEN, 700);
    model.max_frame_written(700, env.rx_env.apb.complete_cycle);
    env.cycles(20);
    counter_read(frames_addr, frames_before);
    counter_read(errors_addr, errors_before);

    if (express) void'(env.rx_env.send_express(796));
    else begin
      jmm_link_packet frags[$];
      int cuts[$] = '{400};
      env.rx_env.build_preemptable(796, cuts, frags);
      foreach (frags[i]) partner.send(frags[i]);
    end

    // /S/ of the final mPacket, read at the edge that ends its cycle
    for (int waited = 0; waited < 2000 && start_word < 0; waited++) begin
      env.cycles(1);
      if ((partner.xrx.c[0] && partner.xrx.d[7:0] == WIRE_START) ||
          (partner.xrx.c[4] && partner.xrx.d[39:32] == WIRE_START)) begin
        starts++;
        if (starts == (express ? 1 : 2)) start_word = jmm_now();
      end
    end
    if (start_word < 0) begin
      env.fail("receive frame not seen on xgmii_rxd");
      return;
    end
    end_word = start_word + (express ? 101 : 51);
    planned = end_word + d;

    fork
      begin
        for (int waited = 0; waited < 200 && term_seen < 0; waited++) begin
          env.cycles(1);
          for (int lane = 0; lane < 8; lane++)
          if (partner.xrx.c[lane] && partner.xrx.d[8*lane+:8] == WIRE_TERM && term_seen < 0)
            term_seen = jmm_now();
        end
      end
    join_none

    // The model needs the change before it sees the /T/ word
    model.max_frame_written(1518, planned);
    wait_until(planned - write_latency, "receive MAX_FRAME_LEN write");
    env.reg_write(JMM_REG_MAX_FRAME_LEN, 1518);
    check(env.rx_env.apb.complete_cycle == planned, $sformatf(
          "MAX_FRAME_LEN write completed in cycle %0d, planned %0d", env.rx_env.apb.complete_cycle,
          planned));
    partner.wait_idle(40);
    env.cycles(40);
    check(term_seen == end_word, $sformatf(
          "/T/ word on xgmii_rxd in cycle %0d, %0d expected", term_seen, end_word));

    good = planned + 1 <= end_word + jmm_model_rx::max_frame_delay;
    counter_read(frames_addr, frames_after);
    counter_read(errors_addr, errors_after);
    check(frames_after - frames_before == good && errors_after - errors_before == !good, $sformatf(
          "%s frame with the write %0d cycles after its /T/ word: %0d good and %0d bad counted, %s expected",
          express ? "express" : "preemptable",
          d,
          frames_after - frames_before,
          errors_after - errors_before,
          good ? "good" : "bad"
          ));
    if (good) good_seen++;
    else bad_seen++;
    $display("RX_MAX_FRAME_LEN %s write %0d cycles after the /T/ word: %s", express ? "express" :
             "preemptable", d, good ? "good" : "over-length");
  endtask

  task rx_max_frame_len_write();
    int good_seen = 0;
    int bad_seen = 0;
    env.configure(8'hF0, 1);
    env.use_partner(1);
    measure_write_latency();
    for (int express = 0; express < 2; express++)
      for (int d = -2; d <= 4; d++) rx_case(express, d, good_seen, bad_seen);
    env.reg_write(JMM_REG_MAX_FRAME_LEN, JMM_MAX_FRAME_LEN_RESET);
    env.rx_env.model_rx.max_frame_written(JMM_MAX_FRAME_LEN_RESET,
                                          env.rx_env.apb.complete_cycle);
    check(good_seen > 0 && bad_seen > 0, $sformatf(
          "%0d good and %0d over-length outcomes, both expected", good_seen, bad_seen));
    check(env.rx_env.failures == 0, $sformatf(
          "receive streams differ from the model: %s", env.rx_env.reason));
  endtask
  // START AFTER AN /E/ ENDING
  // A short frame whose last beat has a bad tkeep, so it ends with /E/ and
  // nothing is drained, then a frame on the same class after 0 to 20 idle
  // cycles at the port. For the preemptable client the /S/ follows the
  // first beat by 7 cycles in lane 0 and 6 in lane 4, and by one more cycle
  // in lane 0 after an /E/ ending. An express /S/ follows by 6 or 7 cycles
  // in every case. The same after a good frame for comparison.
  task start_after_error();
    int idle[6] = '{0, 1, 2, 4, 8, 20};
    string lines[$];
    for (int express = 0; express < 2; express++) begin
      env.configure(express ? 8'hFF : 8'h00, 0);
      env.counters_mark();
      for (int ended_bad = 0; ended_bad < 2; ended_bad++) begin
        foreach (idle[i]) begin
          int extra[2] = '{0, 0};  // starts with the extra cycle, by lane 0 and 4
          int seen[2] = '{0, 0};
          for (int j = 0; j < 4; j++) begin
            int length = 64 + 4 * j;
            jmm_frame first = env.make_frame(3, length);
            jmm_frame next;
            int lead;
            int stated;
            int lane;
            if (ended_bad) begin
              first.bad_keep_beat = (length + 7) / 8 - 1;
              first.bad_keep = length % 8 == 0 ? 8'h7F : 8'h07;
            end
            env.send(first);
            if (idle[i] == 0) begin
              next = env.make_frame(3, $urandom_range(300, 60));
              env.send(next);
            end else begin
              while (first.last_cycle < 0) env.cycles(1);
              next = env.make_frame(3, $urandom_range(300, 60), first.last_cycle + 1 + idle[i]);
              env.send(next);
            end
            env.drain(20000, "frame after a short one");
            if (next.wire_start_cycle < 0) continue;
            lane = next.wire_start_lane == 0 ? 0 : 1;
            lead = int'(next.wire_start_cycle - next.accept_cycle);
            stated = lane == 0 ? 7 : 6;
            seen[lane]++;
            if (lead == stated + 1) extra[lane]++;
            lines.push_back($sformatf(
                            "START_AFTER %s client, %s, %0d idle cycles at the port, lane %0d: /S/ %0d cycles after the first beat",
                            express ? "express" : "preemptable",
                            ended_bad ? "after /E/" : "after a good frame",
                            next.head_cycle - first.last_cycle - 1,
                            next.wire_start_lane,
                            lead
                            ));
            if (!express)
              check(lead == stated || (ended_bad && lane == 0 && lead == stated + 1), $sformatf(
                    "preemptable /S/ in lane %0d %0d cycles after the first beat, %0d idle cycles after a frame %s",
                    next.wire_start_lane,
                    lead,
                    next.head_cycle - first.last_cycle - 1,
                    ended_bad ? "ended with /E/" : "ended good"
                    ));
            else
              check(lead >= 6 && lead <= 7, $sformatf(
                    "express /S/ in lane %0d %0d cycles after the first beat", next.wire_start_lane,
                    lead));
          end
        end
      end
      env.counters_check();
    end

    // An express frame behind a preemptable frame sent with SMD-E that ends
    // with /E/ at an underrun gap, or good. It is presented while that frame
    // is on the wire, or 0 to 20 cycles after the monitor has seen its /T/.
    env.configure(8'h80, 0);
    env.scoreboard.keep_packets = 1;
    env.counters_mark();
    for (int ended_bad = 0; ended_bad < 2; ended_bad++) begin
      for (int i = -1; i < 6; i++) begin
        for (int j = 0; j < 4; j++) begin
          jmm_frame first = env.make_frame(1, 600 + 4 * j);
          jmm_frame express;
          jmm_mpacket p;
          int lead;
          int late = env.scoreboard.long_gaps;
          if (ended_bad) begin
            first.gap_after_beat = 30;
            first.gap_cycles = 1;
          end
          env.send(first);
          while (first.accept_cycle < 0) env.cycles(1);
          if (i < 0) begin
            env.cycles(20);
            express = env.make_frame(7, $urandom_range(300, 60));
          end else begin
            while (first.end_cycle < 0) env.cycles(1);
            express = env.make_frame(7, $urandom_range(300, 60), jmm_now() + idle[i]);
          end
          env.send(express);
          env.drain(20000, "express frame after a preemptable one");
          p = packet_of(express);
          if (p == null) continue;
          lead = int'(express.wire_start_cycle - express.accept_cycle);

          // the first frame starts on an idle link, so one late start is its own
          late = env.scoreboard.long_gaps - late - 1;
          lines.push_back($sformatf(
                          "START_AFTER express frame %s, %s, lane %0d: /S/ %0d cycles after the first beat, gap %0d octets%s",
                          i < 0 ? "waiting" : $sformatf(
                              "first valid %0d cycles after the /T/ word",
                              express.head_cycle - first.end_cycle
                          ),
                          ended_bad ? "after /E/" : "after a good frame",
                          p.start_lane,
                          lead,
                          p.gap_before,
                          late > 0 ? ", later than the earliest position" : ", at the earliest position"
                          ));
          check(lead >= 6 && lead <= 7, $sformatf(
                "express /S/ in lane %0d %0d cycles after the first beat", p.start_lane, lead));
        end
      end
    end
    env.counters_check();
    env.scoreboard.keep_packets = 0;
    foreach (lines[i]) $display("%s", lines[i]);
  endtask
endclass
