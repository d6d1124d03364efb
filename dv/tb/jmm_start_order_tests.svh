class jmm_start_order_tests extends jmm_gate_fit_tests;
  jmm_egress_tests egress;

  localparam longint OpenNs = 3000;  // class 6 open, then closed, for 6000 ns
  localparam int ExpressLength = 64;
  localparam int PausedLength = 1500;
  localparam int CutLength = 200;  // class 7
  localparam int WholeWords = 19;  // class 0 words before the cut at addFragSize 0

  int rounds_run;

  function new(jmm_tx_env env);
    super.new(env);
    egress = new(env);
  endfunction

  static function bit has_test(string name);
    return name inside {"express_taken_at_fit_end"};
  endfunction

  task run(string name);
    bit [31:0] caps;
    env.reg_read(JMM_REG_CAPS, caps);
    has_gate = caps[JMM_CAPS_GATE_BIT];
    fit.gate_built = has_gate;
    test_name = name;
    env.scoreboard.max_errors_shown = 60;
    fork
      observe();
    join_none
    case (name)
      "express_taken_at_fit_end": taken_at_fit_end();
      default: env.fail($sformatf("no test named %s", name));
    endcase
    finish();
  endtask

  // EXPRESS FRAME TAKEN AS ITS ELIGIBILITY ENDS
  // A class 0 frame is cut for a class 7 frame and paused. The class 6 frame
  // is presented in the last cycle in which it fits before its gate close,
  // so the express client takes its first beat in cycle A, the cycle in which
  // the paused frame could resume. In the second kind of round it still fits
  // one cycle longer and a CLASS_EXPRESS write of 0x80 completes in A - 1.
  // Either way the express frame waits in A, so its header is placed in
  // A + 2 and the continuation follows it. Every addFragSize is run.
  task taken_at_fit_end();
    jmm_gate_list list = make_list(64'd7 * Second, 2 * OpenNs);
    watch_status = 0;
    env.scoreboard.keep_packets = 1;
    egress.measure_write_latency();
    if (has_gate) begin
      set_time(64'd7 * Second);
      list.add(8'hC1, JMM_GCL_OP_SET, OpenNs);
      list.add(8'h81, JMM_GCL_OP_SET, OpenNs);
      write_list(list);
      enable(8'h81);
      request();
      wait_ns(change_at + 2 * Lookahead + 1000);
    end else begin
      $display("%s: gate not built, so no frame stops fitting; only the rounds in which a CLASS_EXPRESS write ends the class's express mapping are run",
               test_name);
    end
    for (int afs = 0; afs < 4; afs++) begin
      if (has_gate) take_round(afs, 0);
      take_round(afs, 1);
    end
    $display("%s: %0d rounds", test_name, rounds_run);
  endtask

  // Last cycle in which a frame fits before a close at t
  function longint last_fit(longint close);
    return cycle_at(close - jmm_fit_model::PipelineNs - jmm_gate_model::wire_ns(ExpressLength) + 1) - 1;
  endfunction

  task take_round(int afs, bit map_write);
    string what = $sformatf("%s, addFragSize %0d, fit ends in A - 2", test_name, afs);
    int cut_words = WholeWords + 8 * afs;  // past the minimum fragment by the same 11 words
    longint close = -1;
    longint reopen = -1;  // first cycle of the window after the probe's
    longint a;
    longint paused_head;
    jmm_fit_probe refused;
    jmm_fit_probe paused;
    jmm_fit_probe cutting;
    jmm_fit_probe express;
    jmm_mpacket packets[$];
    int first;
    int cutter;
    int taken;
    longint resume_octet;
    longint lead;

    if (map_write) what = $sformatf("%s, addFragSize %0d, CLASS_EXPRESS write in A - 1", test_name, afs);
    env.configure(8'hC0, 1, afs);

    // Cycle A from the close, with a probe one cycle past the close of the window before
    if (has_gate) begin
      longint prior;
      close = oper.base + ((now_ns() - oper.base) / oper.cycle_time + 1) * oper.cycle_time - OpenNs;
      while (close - oper.cycle_time < now_ns() + 800) close += oper.cycle_time;
      prior = last_fit(close - oper.cycle_time);
      reopen = cycle_at(close - OpenNs) + 1;
      a = last_fit(close) + (map_write ? 1 : 2);
      check(fit.eligible(6, ExpressLength, prior) && !fit.eligible(6, ExpressLength, prior + 1),
            $sformatf("%s: cycle %0d is not the last before the close at %0d ns in which %0d octets fit",
                      what, prior, close - oper.cycle_time, ExpressLength));
      refused = probe(6, ExpressLength, prior + 1, 1, "one cycle after its last fitting cycle");
    end else a = jmm_now() + 300;
    paused_head = a - 55 - 8 * afs;
    if (has_gate)
      check(fit.eligible(6, ExpressLength, a - 2) && fit.eligible(6, ExpressLength, a - 1) == map_write &&
            !fit.eligible(6, ExpressLength, a - 1 + map_write), $sformatf(
            "%s: class 6 does not fit up to cycle %0d alone before the close at %0d ns",
            what, a - 2 + map_write, close));

    paused = probe(0, PausedLength, paused_head, 1, "frame to be paused");
    cutting = probe(7, CutLength, a - 33, 0, "express frame that cuts the class 0 frame");
    express = probe(6, ExpressLength, a - 2, 0, map_write ?
                    "express frame whose class is mapped away in A" :
                    "express frame in its last fitting cycle");
    if (map_write) begin
      egress.wait_until(a - 1 - egress.write_latency, what);
      egress.set_class_express(8'h80);
      check(apb.complete_cycle == a - 1, $sformatf(
            "%s: CLASS_EXPRESS write completed in cycle %0d, planned for %0d", what,
            apb.complete_cycle, a - 1));
    end
    if (refused != null) wait_probe(refused);
    wait_probe(paused);
    wait_probe(cutting);
    wait_probe(express);
    env.drain(20000, what);
    rounds_run++;

    // SET-UP
    // Class 0 on an idle link, cut after the first word decided with class
    // 7 waiting, then class 7 at the earliest position after the mCRC.
    if (refused != null)
      check(refused.frame.accept_cycle > reopen, $sformatf(
            "%s: class 6 frame presented one cycle after its last fitting cycle taken in cycle %0d, its gate opens again in cycle %0d",
            what, refused.frame.accept_cycle, reopen));
    check(paused.frame.head_cycle == paused_head && paused.frame.accept_cycle == a - 53 - 8 * afs,
          $sformatf("%s: class 0 frame presented in cycle A%s and taken in A%s, planned A-%0d and A-%0d",
                    what, egress.signed_text(paused.frame.head_cycle - a),
                    egress.signed_text(paused.frame.accept_cycle - a), 55 + 8 * afs, 53 + 8 * afs));
    check(cutting.frame.head_cycle == a - 33 && cutting.frame.accept_cycle == a - 31, $sformatf(
          "%s: class 7 frame presented in cycle A%s and taken in A%s, planned A-33 and A-31", what,
          egress.signed_text(cutting.frame.head_cycle - a),
          egress.signed_text(cutting.frame.accept_cycle - a)));
    check(express.frame.head_cycle == a - 2 && express.frame.accept_cycle == a, $sformatf(
          "%s: class 6 frame presented in cycle A%s and taken in A%s, planned A-2 and A", what,
          egress.signed_text(express.frame.head_cycle - a),
          egress.signed_text(express.frame.accept_cycle - a)));

    packets = env.scoreboard.packets;
    first = egress.packet_index(paused.frame.wire_start_cycle);
    cutter = egress.packet_index(cutting.frame.wire_start_cycle);
    taken = egress.packet_index(express.frame.wire_start_cycle);
    if (first < 0 || cutter != first + 1 || taken < 0 || taken + 1 >= packets.size()) begin
      env.fail($sformatf(
               "%s: class 0 first mPacket at index %0d, class 7 at %0d, class 6 at %0d of %0d packets; class 7 must follow the first mPacket and a packet follow class 6",
               what, first, cutter, taken, packets.size()));
      return;
    end
    check(packets[first].kind == jmm_mpacket::KIND_START && packets[first].start_cycle == a - 46 - 8 * afs &&
          packets[first].start_lane == 0 && packets[first].body.size() == 8 * cut_words &&
          packets[first].end_cycle == a - 26, $sformatf(
          "%s: class 0 first mPacket %s with /S/ in A%s, %0d data octets and /T/ in A%s; planned SMD-S in lane 0 of A-%0d, %0d octets, /T/ in A-26",
          what, packets[first].kind.name(), egress.signed_text(packets[first].start_cycle - a),
          packets[first].body.size(), egress.signed_text(packets[first].end_cycle - a), 46 + 8 * afs,
          8 * cut_words));
    check(packets[cutter].start_cycle == a - 24 && packets[cutter].start_lane == 0 &&
          packets[cutter].end_octet == 8 * (a + 2) + 4, $sformatf(
          "%s: class 7 /S/ in lane %0d of A%s and /T/ at octet 8A%s, planned lane 0 of A-24 and 8A+20",
          what, packets[cutter].start_lane, egress.signed_text(packets[cutter].start_cycle - a),
          egress.signed_text(packets[cutter].end_octet - 8 * a)));

    // Paused in A: no continuation decided before A, 5 cycles ahead of its /S/
    foreach (packets[i])
    if (i > first && packets[i].kind == jmm_mpacket::KIND_CONTINUATION && packets[i].start_cycle < a + 5)
      env.fail($sformatf("%s: continuation with /S/ in A%s, so the class 0 frame resumed before cycle A",
                         what, egress.signed_text(packets[i].start_cycle - a)));

    // RESULT
    // SMD-E in lane 0, 6 cycles after the first beat: the gap after class 7
    // allows an /S/ from A+4, so the wire was free before the class 6 header
    // is placed in A+2 and the start is on an idle link (Start order). Then the
    // continuation at the earliest position. Every
    // /S/ is in lane 0 or 4 and the frame takes 76 octets, so (P + 12) is a
    // multiple of 4 at its /T/ and DIC does not move the continuation.
    lead = packets[taken].start_cycle - a;
    check(packets[taken].kind == jmm_mpacket::KIND_EXPRESS && packets[taken].start_lane == 0 &&
          lead == 6, $sformatf(
          "%s: class 6 frame sent as %s with /S/ in lane %0d of A%s, SMD-E in lane 0 of A+6 expected",
          what, packets[taken].kind.name(), packets[taken].start_lane, egress.signed_text(lead)));
    resume_octet = packets[taken].end_octet + 12;
    check(packets[taken+1].kind == jmm_mpacket::KIND_CONTINUATION &&
          packets[taken+1].smd_number == packets[first].smd_number && packets[taken+1].frag_count == 0 &&
          packets[taken+1].start_octet == resume_octet, $sformatf(
          "%s: after the class 6 frame %s, fragment count %0d, at octet 8A%s; SMD-C%0d with fragment count 0 at 8A%s expected",
          what, packets[taken+1].describe(), packets[taken+1].frag_count,
          egress.signed_text(packets[taken+1].start_octet - 8 * a), packets[first].smd_number,
          egress.signed_text(resume_octet - 8 * a)));
    if (has_gate) begin
      longint end_ns = fit.ns(express.frame.end_cycle);
      check(end_ns <= close, $sformatf(
            "%s: class 6 /T/ word in A%s at %0d ns, after its gate close at %0d ns", what,
            egress.signed_text(express.frame.end_cycle - a), end_ns, close));
      $display("%s: class 6 taken in A, /S/ in A%s, /T/ %0d ns before its close, continuation /S/ in A%s",
               what, egress.signed_text(express.frame.wire_start_cycle - a), close - end_ns,
               egress.signed_text(packets[taken+1].start_cycle - a));
    end else
      $display("%s: class 6 taken in A, /S/ in A%s, continuation /S/ in A%s", what,
               egress.signed_text(express.frame.wire_start_cycle - a),
               egress.signed_text(packets[taken+1].start_cycle - a));
    env.scoreboard.packets.delete();
  endtask
endclass
