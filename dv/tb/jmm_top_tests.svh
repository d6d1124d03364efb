class jmm_top_tests;
  jmm_tx_env      env;
  jmm_merge_tests merge_tests;
  jmm_time_tests  time_tests;
  string          reason;
  bit             receive_checked = 1;  // the receive model's result counts too

  function new(jmm_tx_env env);
    this.env = env;
    merge_tests = new(env);
    time_tests = new(env);
  endfunction

  function bit has_test(string name);
    if (jmm_cover_tests::has_test(name)) return 1;
    case (name)
      "smoke", "tx_random", "tx_length_error", "goodput_unfragmented", "link_fault",
      "reset_mid_traffic", "reset_mid_schedule", "express_priority", "random_init", "idle_latency",
      "preemptable_first", "preempt_smoke", "back_to_back_class", "pm8_splice_after_fault":
      return 1;
      default:
      return merge_tests.has_test(name) || time_tests.has_test(name) ||
          jmm_egress_tests::has_test(name) || jmm_gate_fit_tests::has_test(name) ||
          jmm_start_order_tests::has_test(name) || jmm_gate_change_tests::has_test(name) ||
          jmm_hold_tests::has_test(name) || jmm_review_tests::has_test(name);
    endcase
  endfunction

  task run(string name, output bit passed);
    reason = "";
    case (name)
      "smoke", "random_init": smoke();
      "tx_random": tx_random();
      "tx_length_error": tx_length_error();
      "goodput_unfragmented": goodput_unfragmented();
      "link_fault": link_fault();
      "reset_mid_traffic": reset_mid_traffic();
      "reset_mid_schedule": reset_mid_schedule();
      "express_priority": express_priority();
      "idle_latency": idle_latency();
      "preemptable_first": preemptable_first();
      "preempt_smoke": preempt_smoke();
      "back_to_back_class": back_to_back_class();
      "pm8_splice_after_fault": pm8_splice_after_fault();
      default:
      if (merge_tests.has_test(name)) merge_tests.run(name);
      else if (time_tests.has_test(name)) time_tests.run(name);
      else if (jmm_egress_tests::has_test(name)) begin
        jmm_egress_tests egress_tests = new(env);
        egress_tests.run(name);
      end
      else if (jmm_gate_fit_tests::has_test(name)) begin
        jmm_gate_fit_tests fit_tests = new(env);
        fit_tests.run(name);
      end
      else if (jmm_start_order_tests::has_test(name)) begin
        jmm_start_order_tests start_tests = new(env);
        start_tests.run(name);
      end
      else if (jmm_gate_change_tests::has_test(name)) begin
        jmm_gate_change_tests change_tests = new(env);
        change_tests.run(name);
      end
      else if (jmm_hold_tests::has_test(name)) begin
        jmm_hold_tests hold_tests = new(env);
        hold_tests.run(name);
      end
      else if (jmm_review_tests::has_test(name)) begin
        jmm_review_tests review_tests = new(env);
        review_tests.run(name);
      end
      else if (jmm_cover_tests::has_test(name)) begin
        jmm_cover_tests cover_tests = new(env);
        cover_tests.run(name);
      end else env.fail($sformatf("no test named %s", name));
    endcase
    env.scoreboard.final_check();
    env.report();
    passed = env.passed();
  endtask

  function void check(bit condition, string text);
    if (!condition) env.fail(text);
  endfunction

  // SMOKE
  task smoke();
    int lengths[] = '{64, 1, 59, 60, 61, 1514, 127, 128, 129, 1000};
    env.configure(8'hF0, 1);
    env.counters_mark();
    foreach (lengths[i]) begin
      env.send(env.make_frame(7 - (i % 2) * 7, lengths[i]));
      env.send(env.make_frame(i % 8, lengths[lengths.size()-1-i]));
    end
    env.drain();
    env.counters_check();
    check(env.scoreboard.matched[1] > 0 && env.scoreboard.matched[0] > 0,
          "smoke sent no frame of one of the clients");
  endtask

  // PREEMPTABLE FRAME FIRST
  // The first frame after reset is preemptable, once with preemption active
  // and once with it inactive after a second reset.
  task preemptable_first();
    for (int pass = 0; pass < 2; pass++) begin
      env.configure(8'hF0, pass == 0);
      env.send(env.make_frame(2, 100));
      env.drain(2000, $sformatf(
                "preemptable first frame, preemption %s", pass == 0 ? "active" : "inactive"));
      env.send(env.make_frame(6, 100));
      env.send(env.make_frame(1, 300));
      env.drain(2000, "frames after the first");
      if (pass == 0) begin
        env.assert_reset();
        env.cycles(4);
        env.reset_model();
        env.bridge.abort_request = 0;
        env.rx_env.model_rx.reset();
        env.release_reset();
        env.cycles(4);
      end
    end
  endtask

  // PREEMPTION
  // Long preemptable frames with express frames arriving at random points
  // in them, for every addFragSize. Every cut, continuation and mCRC is
  // checked on the wire and every express wait against the bound.
  task preempt_smoke();
    env.cfg.check_wait_bound = 1;
    for (int afs = 0; afs < 4; afs++) begin
      env.configure(8'hF0, 1, afs);
      env.counters_mark();
      for (int i = 0; i < 12; i++) begin
        jmm_frame long_frame = env.make_frame($urandom_range(3, 0), $urandom_range(1514, 600));
        env.send(long_frame);
        while (long_frame.accept_cycle < 0) env.cycles(1);
        env.cycles($urandom_range(150, 0));
        env.send(env.make_frame($urandom_range(7, 4), $urandom_range(200, 60)));
        if (i % 3 == 0) env.send(env.make_frame($urandom_range(7, 4), 64));
        env.drain();
      end
      env.counters_check();
    end
    check(env.scoreboard.continuations > 0, "no frame was preempted");
    env.cfg.check_wait_bound = 0;
  endtask

  // IDLE-LINK LATENCY
  // Single frames on an idle link, each presented at a different phase. The
  // latency from the head of the class to /S/ must be the same for every
  // frame of one client and at most 12 cycles.
  task idle_latency();
    longint latency[2][$];
    env.configure(8'hF0, 1);
    for (int i = 0; i < 24; i++) begin
      jmm_frame f = env.make_frame(i % 2 ? 5 : 2, 64 + 37 * i);
      env.send(f);
      env.drain();
      env.cycles(i % 5);
      latency[i%2].push_back(f.wire_start_cycle - f.head_cycle);
      if ($test$plusargs("DEBUG"))
        $display(
            "idle frame %0d head %0d accept %0d /S/ %0d",
            f.id,
            f.head_cycle,
            f.accept_cycle,
            f.wire_start_cycle
        );
    end
    for (int c = 0; c < 2; c++) begin
      string text = "";
      foreach (latency[c][i]) text = {text, $sformatf(" %0d", latency[c][i])};
      $display("IDLE_LATENCY %s cycles:%s", c ? "express" : "preemptable", text);
      foreach (latency[c][i]) begin
        check(latency[c][i] == latency[c][0], $sformatf(
              "%s idle-link latency %0d cycles, first frame %0d",
              c ? "express" : "preemptable",
              latency[c][i],
              latency[c][0]
              ));
        check(latency[c][i] <= 12, $sformatf(
              "%s idle-link latency %0d cycles", c ? "express" : "preemptable", latency[c][i]));
      end
    end
  endtask

  // RANDOM TRAFFIC
  // Every length once in random order, on random classes, with bursts
  // queued at once and stretches of sparse arrivals.
  task random_phase(int first, int last, bit [7:0] express_classes, bit preempt);
    int lengths[$];
    longint clock = jmm_now();
    jmm_burst burst = new();
    int left = 0;
    env.configure(express_classes, preempt);
    env.cfg.check_wait_bound = preempt;
    env.counters_mark();
    for (int n = first; n <= last; n++) lengths.push_back(n);
    lengths.shuffle();
    foreach (lengths[i]) begin
      jmm_frame f = new();
      if (left == 0) begin
        if (!burst.randomize()) env.fail("burst randomization failed");
        left = burst.frames;
        clock += burst.pause;
      end
      left--;
      f.cls = burst.pick_class();
      f.tag = $urandom;
      f.ts_request = 0;
      f.set_length(lengths[i]);
      clock += $urandom_range(burst.spacing, 0);
      f.arrival_cycle = clock;
      env.send(f);
    end
    env.drain(lengths.size() * 400);
    env.counters_check();
    env.cfg.check_wait_bound = 0;
  endtask

  task tx_random();
    bit [7:0] mask = $urandom;
    if (mask == 8'h00 || mask == 8'hFF) mask = 8'h5A;
    random_phase(1, 1514, mask, 1);
    random_phase(1, 200, ~mask, 0);
    random_phase(1300, 1514, mask, 1);
    for (int lane = 0; lane < 8; lane++)
      check(env.scoreboard.coverage.end_lane_seen[lane] > 0, $sformatf(
            "no frame ended in lane %0d", lane));
    check(
        env.scoreboard.coverage.start_lane_seen[0] > 0 &&
          env.scoreboard.coverage.start_lane_seen[4] > 0,
        "starts not seen in both lanes");
  endtask

  // LENGTH ERRORS
  // Each bad frame is followed by a good one on the same class, which must
  // come through intact.
  task error_pair(int cls, int length, int tuser_length, int gap_after_beat, int gap_cycles);
    jmm_frame bad = env.make_frame(cls, length);
    bad.tuser_length = tuser_length;
    bad.gap_after_beat = gap_after_beat;
    bad.gap_cycles = gap_cycles;
    env.send(bad);
    env.send(env.make_frame(cls, 64 + $urandom_range(200, 0)));
    env.drain(20000, bad.describe());
  endtask

  task tx_length_error();
    env.configure(8'hF0, 1);
    env.counters_mark();
    for (int client = 0; client < 2; client++) begin
      int cls = client ? 6 : 2;
      error_pair(cls, 100, 150, -1, 0);  // tlast early
      error_pair(cls, 150, 100, -1, 0);  // tlast late
      error_pair(cls, 61, 60, -1, 0);  // last tkeep one octet long
      error_pair(cls, 60, 61, -1, 0);  // last tkeep one octet short
      error_pair(cls, 30, 20, -1, 0);  // late, below the padded length
      error_pair(cls, 9, 8, -1, 0);  // tlast missing on the only claimed beat
      error_pair(cls, 10, 0, -1, 0);  // zero length field
      error_pair(cls, 400, 400, 10, 20);  // underrun mid-frame
      error_pair(cls, 400, 400, 0, 5);  // underrun after the first beat
      error_pair(cls, 200, 400, 10, 3);  // underrun before the early tlast
      error_pair(cls, 1600, 1600, -1, 0);  // over-length
      error_pair(cls, 1515, 1515, -1, 0);  // one octet over
      error_pair(cls, 1514, 1514, -1, 0);  // exactly the maximum
    end

    // a lower maximum frame length, taken at the first beat
    env.reg_write(JMM_REG_MAX_FRAME_LEN, 1000);
    env.cfg.max_frame_octets = 1000;
    for (int client = 0; client < 2; client++) begin
      int cls = client ? 5 : 1;
      error_pair(cls, 997, 997, -1, 0);  // one octet over, 992 octets sent
      error_pair(cls, 996, 996, -1, 0);  // exactly the maximum
    end
    env.reg_write(JMM_REG_MAX_FRAME_LEN, JMM_MAX_FRAME_LEN_RESET);
    env.cfg.max_frame_octets = JMM_MAX_FRAME_LEN_RESET;
    env.counters_check();
    check(env.scoreboard.error_endings[0] == 13 && env.scoreboard.error_endings[1] == 13, $sformatf(
          "%0d and %0d /E/ endings seen, 13 each sent",
          env.scoreboard.error_endings[0],
          env.scoreboard.error_endings[1]
          ));
  endtask

  // GOODPUT
  // One client at full load. Measured over whole mPackets from one /S/ to
  // the /S/ after the last frame counted.
  task goodput_unfragmented();
    int sizes[] = '{64, 65, 128, 1500, 1514};
    env.configure(8'h80, 1);
    env.scoreboard.keep_packets = 1;
    foreach (sizes[s]) begin
      int count = 40000 / (sizes[s] + 24);
      longint first_octet;
      longint last_octet;
      longint data_octets = 0;
      real measured;
      real expected;
      env.scoreboard.packets.delete();
      env.cfg.strict_back_to_back = 1;
      env.scoreboard.strict_skip  = 1;
      for (int i = 0; i < count; i++) env.send(env.make_frame(1, sizes[s]));
      env.drain(count * (sizes[s] / 8 + 100));
      env.cfg.strict_back_to_back = 0;
      if (env.scoreboard.packets.size() != count) begin
        env.fail($sformatf(
                 "goodput at %0d octets: %0d packets for %0d frames",
                 sizes[s],
                 env.scoreboard.packets.size(),
                 count
                 ));
        continue;
      end

      // the first packet may start on an idle link, so start from the second
      first_octet = env.scoreboard.packets[1].start_octet;
      last_octet  = env.scoreboard.packets[count-1].start_octet;
      for (int i = 1; i < count - 1; i++) data_octets += env.scoreboard.packets[i].body.size();
      measured = real'(data_octets) / real'(last_octet - first_octet);
      expected = real'(sizes[s]) / real'(sizes[s] + 24);
      $display("GOODPUT size %0d frames %0d measured %0.5f computed %0.5f ratio %0.5f", sizes[s],
               count - 2, measured, expected, measured / expected);
      check(measured >= expected * 0.995 && measured <= expected * 1.005, $sformatf(
            "goodput %0.5f at %0d octets, computed %0.5f", measured, sizes[s], expected));
    end
  endtask

  // BACK-TO-BACK FRAMES OF ONE CLASS
  // Frames of 60 and 65 octets queued at once on the express class alone,
  // on the preemptable class alone, and on both together. Every /S/ after
  // the first must be at the earliest position of the deficit idle rule,
  // and the goodput must be D / (D + 24).
  // The deficit idle rule from one of the four start counts, applied to the
  // packets from 'first' on; returns the start count that fits every /S/, or -1
  function int idle_rule_fit(int first, ref string detail);
    jmm_mpacket packets[$] = env.scoreboard.packets;
    for (int start = 0; start < 4; start++) begin
      int deficit = start;
      bit fits = 1;
      for (int i = first + 1; i < packets.size() && fits; i++) begin
        longint p = packets[i-1].end_octet;
        int r = int'((p + 12) % 4);
        longint earliest;
        if (r == 0) earliest = p + 12;
        else if (deficit + r <= 3) begin
          earliest = p + 12 - r;
          deficit += r;
        end else begin
          earliest = p + 12 + (4 - r);
          deficit -= 4 - r;
        end
        if (packets[i].start_octet != earliest) begin
          fits = 0;
          if (start == 0)
            detail = $sformatf(
                "/S/ of packet %0d at octet %0d, /T/ before it at %0d, earliest %0d",
                i,
                packets[i].start_octet,
                p,
                earliest
            );
        end
      end
      if (fits) return start;
    end
    return -1;
  endfunction

  task back_to_back_class();
    int sizes[2] = '{60, 65};
    string names[3] = '{"express class", "preemptable class", "express and preemptable class"};
    env.configure(8'h80, 1);
    env.scoreboard.keep_packets = 1;
    foreach (sizes[s]) begin
      for (int mode = 0; mode < 3; mode++) begin
        int count = 40000 / (sizes[s] + 24);
        int kinds[2];
        longint data_octets = 0;
        real measured;
        real expected = real'(sizes[s]) / real'(sizes[s] + 24);
        string detail = "";
        string what = $sformatf("%0d-octet frames, %s", sizes[s], names[mode]);
        env.counters_mark();
        env.scoreboard.packets.delete();
        env.cfg.strict_back_to_back = 1;
        env.scoreboard.strict_skip  = 1;
        for (int i = 0; i < count; i++) begin
          int cls = mode == 0 ? 7 : (mode == 1 ? 1 : (i % 2 ? 1 : 7));
          env.send(env.make_frame(cls, sizes[s]));
        end
        env.drain(count * 40, what);
        env.cfg.strict_back_to_back = 0;
        env.counters_check();
        if (env.scoreboard.packets.size() != count) begin
          env.fail($sformatf(
                   "%s: %0d packets on the wire for %0d frames",
                   what,
                   env.scoreboard.packets.size(),
                   count
                   ));
          continue;
        end

        // Gaps, from the second packet on since the first may follow an idle link
        if (idle_rule_fit(0, detail) < 0)
          env.fail($sformatf("%s: a gap is longer than the deficit idle rule allows, %s", what,
                             detail));
        foreach (env.scoreboard.packets[i])
        kinds[env.scoreboard.packets[i].kind == jmm_mpacket::KIND_EXPRESS]++;
        check(kinds[1] == (mode == 1 ? 0 : (mode == 0 ? count : (count + 1) / 2)) && kinds[0] == count -
                kinds[1], $sformatf(
              "%s: %0d express and %0d preemptable packets", what, kinds[1], kinds[0]));

        // Goodput over whole packets from the second /S/ to the last
        for (int i = 1; i < count - 1; i++) data_octets += env.scoreboard.packets[i].body.size();
        measured = real'(data_octets) /
            real'(env.scoreboard.packets[count-1].start_octet - env.scoreboard.packets[1].start_octet);
        $display("BACK_TO_BACK %s: %0d packets, goodput %0.5f, D/(D+24) %0.5f", what, count - 2,
                 measured, expected);
        check(measured >= expected * 0.995 && measured <= expected * 1.005, $sformatf(
              "%s: goodput %0.5f, D/(D+24) gives %0.5f", what, measured, expected));
      end
    end
    env.scoreboard.keep_packets = 0;
  endtask

  // PM-8: SPLICE AFTER A LINK DOWN THE PARTNER NEVER SAW
  // Frame A is cut once. While its continuation is on the wire, a local
  // fault shorter than the rest of that mPacket reaches our receiver, so
  // our frame count restarts and frame B, also cut once, starts with
  // SMD-S0 again. The link model then loses A's continuation and B's first
  // mPacket: A's first mPacket and B's continuation come back to our
  // receiver, which accepts the continuation on its counts and closes the
  // frame bad on the running CRC.
  task cut_once(jmm_frame f);
    env.send(f);
    while (f.accept_cycle < 0) env.cycles(1);
    env.cycles(4);
    env.send(env.make_frame(6, 100));
    env.drain();
  endtask

  task pm8_splice_after_fault();
    jmm_partner partner = env.rx_env.partner;
    jmm_link_packet starts[$];
    jmm_link_packet continuations[$];
    bit [11:0] counters[4] = '{
        JMM_REG_CNT_RX_PRE_FRAMES,
        JMM_REG_CNT_RX_PRE_ERRORS,
        JMM_REG_CNT_FRAG_RX,
        JMM_REG_CNT_ASM_ERROR
    };
    string names[4] = '{"RX_PRE_FRAMES", "RX_PRE_ERRORS", "FRAG_RX", "ASM_ERROR"};
    int expected[4] = '{0, 1, 1, 0};
    bit [31:0] counts[4];
    int first_packet;
    longint link_back = -1;
    env.configure(8'hF0, 1, 0);
    env.use_partner(1);

    // A short local fault first, so the frame count starts from a link-up
    partner.send(partner.fault(1'b0, 4));
    while (env.cfg.link_up) env.cycles(1);
    while (!env.cfg.link_up) env.cycles(1);
    env.cycles(20);
    first_packet = partner.tx_packets.size();

    // Frame A, and the fault while its continuation is on the wire
    begin
      jmm_frame a = env.make_frame(2, 800);
      env.send(a);
      while (a.accept_cycle < 0) env.cycles(1);
      env.cycles(4);
      env.send(env.make_frame(6, 100));
      while (!(partner.tx_decoder.in_frame && partner.tx_decoder.position >= 8 &&
               partner.tx_decoder.current.octet6 == WIRE_SMD_C0))
      env.cycles(1);
      partner.send(partner.fault(1'b0, 4));
      while (env.cfg.link_up) env.cycles(1);
      while (!env.cfg.link_up) env.cycles(1);
      link_back = jmm_now();
      env.drain();
    end
    cut_once(env.make_frame(2, 800));

    // The mPackets as they left
    for (int i = first_packet; i < partner.tx_packets.size(); i++) begin
      jmm_link_packet mp = partner.tx_packets[i];
      if (mp.octet6 == WIRE_PREAMBLE && mp.octet7 inside {WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2,
                                                         WIRE_SMD_S3})
        starts.push_back(mp);
      else if (mp.octet6 inside {WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3})
        continuations.push_back(mp);
    end
    if (starts.size() != 2 || continuations.size() != 2) begin
      env.fail($sformatf("%0d first mPackets and %0d continuations for two frames cut once",
                         starts.size(), continuations.size()));
      return;
    end
    if (jmm_cycle_at(continuations[0].end_time) <= link_back)
      env.fail("the local fault outlasted the continuation it was meant to fall inside");
    check(starts[0].octet7 == WIRE_SMD_S0 && starts[1].octet7 == WIRE_SMD_S0, $sformatf(
          "first mPackets of A and B carry %02h and %02h, SMD-S0 expected for both",
          starts[0].octet7,
          starts[1].octet7
          ));
    check(continuations[1].octet6 == WIRE_SMD_C0 && continuations[1].octet7 == WIRE_FRAG_0,
          "B's continuation does not carry SMD-C0 with fragment count 0");

    // Link model: A's continuation and B's first mPacket are lost
    foreach (counters[i]) env.reg_read(counters[i], counts[i]);
    partner.send(starts[0]);
    partner.send(continuations[1]);
    partner.wait_idle(60);
    foreach (counters[i]) begin
      bit [31:0] value;
      env.reg_read(counters[i], value);
      check(value - counts[i] == expected[i], $sformatf(
            "%s moved by %0d after the splice, %0d expected", names[i], value - counts[i],
            expected[i]));
    end
    env.use_partner(0);
  endtask

  // LINK FAULT
  task traffic_burst(int frames, int spacing);
    longint clock = jmm_now();
    for (int i = 0; i < frames; i++) begin
      jmm_frame f = env.make_frame($urandom_range(7, 0), $urandom_range(1514, 1));
      clock += $urandom_range(spacing, 0);
      f.arrival_cycle = clock;
      env.send(f);
    end
  endtask

  task check_status(bit local_fault, bit remote_fault, string when);
    bit [31:0] status;
    env.reg_read(JMM_REG_MM_STATUS, status);
    check(status[4] == local_fault && status[5] == remote_fault, $sformatf(
          "MM_STATUS %08h %s", status, when));
  endtask

  task wait_link_up(int max_cycles);
    int waited = 0;
    while (!env.cfg.link_up && waited < max_cycles) begin
      env.cycles(1);
      waited++;
    end
    check(env.cfg.link_up, "fault did not clear");
  endtask

  task link_fault();
    int remote_before;
    int sets_before;
    env.configure(8'hF0, 1);

    // clean traffic in loopback
    traffic_burst(40, 20);
    env.drain();

    // local fault in mid-traffic from the partner
    env.rx_env.partner.mode = jmm_partner::PARTNER;
    env.cfg.loopback = 0;
    env.cycles(50);
    env.counters_mark();
    traffic_burst(200, 30);
    env.cycles(600);
    remote_before = env.scoreboard.remote_fault_sets;
    env.rx_env.partner.send(env.rx_env.partner.fault(0, 2000));
    env.cycles(500);
    check_status(1, 0, "during local fault");
    wait_link_up(5000);
    check(env.scoreboard.remote_fault_sets > remote_before,
          "no remote fault sent while local fault was received");
    env.drain();
    check_status(0, 0, "after local fault");
    env.counters_check();
    check(env.scoreboard.drops[0] + env.scoreboard.drops[1] > 0, "no frame dropped in the fault");

    // remote fault received: idles only, frames drained
    env.counters_mark();
    traffic_burst(120, 30);
    env.cycles(500);
    sets_before = env.scoreboard.local_fault_sets + env.scoreboard.remote_fault_sets;
    env.rx_env.partner.send(env.rx_env.partner.fault(1, 2000));
    env.cycles(500);
    check_status(0, 1, "during remote fault");
    wait_link_up(5000);
    check(env.scoreboard.local_fault_sets + env.scoreboard.remote_fault_sets == sets_before,
          "ordered sets sent while remote fault was received");
    env.drain();
    check_status(0, 0, "after remote fault");
    env.counters_check();

    // back to loopback
    env.rx_env.partner.wait_idle(50);
    env.rx_env.partner.mode = jmm_partner::LOOPBACK;
    env.cfg.loopback = 1;
    env.cycles(200);
    env.counters_mark();
    traffic_burst(60, 20);
    env.drain();
    env.counters_check();
  endtask

  // RESET IN MID-TRAFFIC
  task reset_mid_traffic();
    bit [31:0] value;
    bit err;
    env.configure(8'hF0, 1);
    traffic_burst(80, 5);
    env.cycles(1500 + $urandom_range(400, 0));

    env.assert_reset();
    env.cycles(2);
    env.reset_model();
    env.bridge.abort_request = 0;

    // an APB access and frames presented while in reset
    env.rx_env.apb.vif.psel   <= 1'b1;
    env.rx_env.apb.vif.pwrite <= 1'b0;
    env.rx_env.apb.vif.paddr  <= JMM_REG_ID;
    env.cycles(1);
    env.rx_env.apb.vif.penable <= 1'b1;
    env.send(env.make_frame(7, 100));
    env.send(env.make_frame(1, 200));
    env.cycles(6);
    env.rx_env.apb.vif.psel <= 1'b0;
    env.rx_env.apb.vif.penable <= 1'b0;
    env.cycles(1);

    // The receive model has seen the cut frame come round the loop by now.
    env.rx_env.model_rx.reset();

    // first cycle after reset: an access and the frames already waiting
    env.release_reset();
    env.rx_env.apb.read(JMM_REG_ID, value, err);
    check(!err && value == JMM_ID_VALUE, $sformatf(
          "ID read in the first cycle after reset gave %08h err %0d", value, err));
    env.drain(20000, "frames waiting at reset");

    env.configure(8'h0F, 1);
    env.counters_mark();
    traffic_burst(60, 10);
    env.drain();
    env.counters_check();
  endtask

  // RESET IN MID-SCHEDULE
  // A running gate list with hold entries and every gate open, then reset in
  // mid-traffic. After reset the gate is disabled and its status is back at
  // its reset value.
  task reset_mid_schedule();
    bit [31:0] value;
    bit err;
    bit [1:0] ops[4] = '{2'd1, 2'd2, 2'd0, 2'd1};
    if (env.rx_env.has_gate != 0) begin
      for (int i = 0; i < 4; i++) begin
        env.rx_env.apb.write(JMM_REG_GCL_BASE + 12'(8 * i), {22'd0, ops[i], 8'hFF}, err);
        check(!err, "list entry write refused");
        env.rx_env.apb.write(JMM_REG_GCL_BASE + 12'(8 * i + 4), 32'd256, err);
        check(!err, "list interval write refused");
      end
      env.rx_env.apb.write(JMM_REG_GATE_ADMIN_LEN, 4, err);
      env.rx_env.apb.write(JMM_REG_GATE_ADMIN_CYCLE, 1024, err);
      env.rx_env.apb.write(JMM_REG_GATE_CTRL, 3, err);
      check(!err, "gate enable and change request refused");
      env.cycles(1200);
      env.rx_env.apb.read(JMM_REG_GATE_STATUS, value, err);
      check(value[1] == 1'b1, $sformatf("GATE_STATUS %08h: no list running before reset", value));
    end
    reset_mid_traffic();
    env.rx_env.apb.read(JMM_REG_GATE_STATUS, value, err);
    check(value == (env.rx_env.has_gate != 0 ? 32'h0000_FF00 : 32'h0), $sformatf(
          "GATE_STATUS %08h after reset", value));
    env.rx_env.apb.read(JMM_REG_GATE_CTRL, value, err);
    check(value == 32'h0, $sformatf("GATE_CTRL %08h after reset", value));
  endtask

  // EXPRESS PRIORITY WITHOUT PREEMPTION
  // Frames queue behind a long preemptable frame sent as SMD-E. At its end
  // the express frames go first, highest class first, then the preemptable
  // ones, highest class first.
  task express_priority();
    env.configure(8'hF0, 0);
    for (int round = 0; round < 4; round++) begin
      jmm_frame long_frame;
      jmm_frame waiting[$];
      int first;
      int k = 0;
      int cls_order[8] = '{7, 6, 5, 4, 3, 2, 1, 0};
      long_frame = env.make_frame(round, 1514);
      env.send(long_frame);
      while (long_frame.accept_cycle < 0) env.cycles(1);
      env.cycles(10 + 40 * round);

      first = env.scoreboard.wire_sequence.size();
      for (int cls = 0; cls < 8; cls++) begin
        if (cls == round) continue;
        waiting.push_back(env.make_frame(cls, 64 + 100 * round + cls));
        env.send(waiting[$]);
      end
      env.drain();

      check(env.scoreboard.wire_sequence[first] == long_frame, "long frame not sent whole first");
      for (int i = 0; i < 8; i++) begin
        jmm_frame seen;
        if (cls_order[i] == round) continue;
        seen = env.scoreboard.wire_sequence[first+1+k];
        check(
            seen.cls == cls_order[i], $sformatf(
            "frame %0d after the long frame was class %0d, expected %0d", k, seen.cls, cls_order[i]
            ));
        k++;
      end
    end
  endtask
endclass
