class jmm_hold_tests extends jmm_gate_fit_tests;
  jmm_ptp_clock  ptp;
  jmm_gate_model hold_model;  // exact hold of the running round

  localparam int ListCycles = 3;
  localparam bit [7:0] AdminStates = 8'h0F;
  localparam bit [7:0] ExpressClasses = 8'hF0;
  localparam int ReleaseClass = 0;
  localparam int HeldClass = 2;  // presented after hold rises
  localparam int ExpressClass = 5;
  localparam int StartReach = 10;  // cycles before an /S/ in which hold must have been low
  localparam longint CountPoint = 1000;  // ns into a cycle, where every list has hold low
  localparam longint SwitchPoint = 5000;  // ns into the report list's cycle, in entry 2

  // ROUND STATE
  string    round_name;
  longint   round_from;  // first cycle the round's reads are checked
  longint   start_cycle;  // c_e of the first list's start
  longint   pending_from;  // cycle of the last request
  longint   switch_cycle;  // c_e of the last switch
  int       reads;
  int       wrong;
  int       same_cycle_holds;
  int       edge_reads[2];  // reads in the first cycle of a rise and of a fall
  jmm_fit_probe release_probes[$];
  longint   release_ends[$];  // cycle in which the probe's entry ends
  jmm_fit_probe held_probes[$];
  longint   held_falls[$];  // first cycle with hold low after the probe is presented
  jmm_fit_probe express_probes[$];
  longint   express_ends[$];

  // TEST TOTALS
  int       rounds;
  int       total_reads;
  int       total_wrong;
  int       total_edges[2];
  int       same_cycle_total;
  int       starts_checked;

  function new(jmm_tx_env env);
    super.new(env);
    ptp = new();
  endfunction

  static function bit has_test(string name);
    return name inside {"hold_short_advance"};
  endfunction

  task run(string name);
    bit [31:0] caps;
    env.reg_read(JMM_REG_CAPS, caps);
    has_gate = caps[JMM_CAPS_GATE_BIT];
    fit.gate_built = has_gate;
    test_name = name;
    env.scoreboard.max_errors_shown = 60;
    expect_refusals = 0;
    watch_status = 0;
    fork
      observe();
    join_none
    case (name)
      "hold_short_advance": short_advance();
      default: env.fail($sformatf("no test named %s", name));
    endcase
    finish();
  endtask

  // LISTS
  // Four entries, hold entries between release entries
  function jmm_gate_list report_list();
    jmm_gate_list list = make_list(0, 7600);
    list.add(8'hBF, JMM_GCL_OP_RELEASE, 2200);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 1500);
    list.add(8'hFF, JMM_GCL_OP_RELEASE, 2600);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 1300);
    return list;
  endfunction

  // Three hold entries in a row, and one before the wrap to entry 0
  function jmm_gate_list consecutive_list();
    jmm_gate_list list = make_list(0, 6400);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 1800);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 700);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 400);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 900);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 2000);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 600);
    return list;
  endfunction

  // Hold entries of 40 to 100 ns, shorter than most advances, with release
  // entries of 120 and 40 ns between the last three, so up to three are
  // pending at once.
  function jmm_gate_list short_list();
    jmm_gate_list list = make_list(0, 5900);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 2000);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 40);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 1500);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 100);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 120);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 60);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 40);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 40);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 2000);
    return list;
  endfunction

  // Entry 0 holds, so the gate walker loads a set hold bit at the switch
  function jmm_gate_list switch_list();
    jmm_gate_list list = make_list(0, 5400);
    list.add(8'hF0, JMM_GCL_OP_HOLD, 800);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 2000);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 600);
    list.add(8'h0F, JMM_GCL_OP_RELEASE, 2000);
    return list;
  endfunction

  function longint entry_offset(jmm_gate_list list, int index);
    longint offset = 0;
    for (int i = 0; i < index; i++) offset += list.interval[i];
    return offset;
  endfunction

  // HOLD SHORT ADVANCE
  task short_advance();
    int report_advances[] = '{0, 1, 2, 3, 8, 56, 150, 255};
    int other_advances[] = '{0, 1, 2, 56, 150, 255};
    int change_advances[] = '{0, 1, 2, 150};
    if (!has_gate) begin
      gate_absent();
      return;
    end
    set_time(64'd7 * Second);
    ptp.set(apb.complete_cycle, 64'd7 * Second, 0);
    for (longint c = apb.complete_cycle + 2; c < apb.complete_cycle + 2_000_000; c += 99_991)
    check(ptp.ns_at(c) == fit.ns(c), $sformatf("%s: the time models part in cycle %0d (%0d and %0d ns)",
                                              test_name, c, ptp.ns_at(c), fit.ns(c)));
    env.configure(ExpressClasses, 1, 0);
    env.cfg.hold_possible = 1;
    env.scoreboard.keep_packets = 1;
    foreach (report_advances[i]) hold_round(report_list(), report_advances[i], "report list");
    foreach (other_advances[i]) hold_round(consecutive_list(), other_advances[i], "consecutive holds");
    foreach (other_advances[i]) hold_round(short_list(), other_advances[i], "short holds");
    foreach (change_advances[i])
      hold_round(report_list(), change_advances[i], "change to a hold entry 0", switch_list());

    $display("%s: %0d rounds, %0d status reads (%0d wrong), %0d reads on a hold rise and %0d on a fall, %0d hold entries entered by both walkers in one cycle, %0d non-express starts checked against hold",
             test_name, rounds, total_reads, total_wrong, total_edges[1], total_edges[0],
             same_cycle_total, starts_checked);
    check(total_edges[1] > 0 && total_edges[0] > 0, $sformatf(
          "%s: no status read fell on the first cycle of a hold rise (%0d) or fall (%0d)",
          test_name, total_edges[1], total_edges[0]));
    check(starts_checked > 0, {test_name, ": no preemptable start was checked against hold"});
    env.scoreboard.keep_packets = 0;
    env.cfg.hold_possible = 0;
  endtask

  task gate_absent();
    bit [31:0] value;
    jmm_frame frame;
    $display("%s: gate not built, so there is no hold to check; the gate registers must read 0 and hold stay low",
             test_name);
    env.configure(ExpressClasses, 1, 0);
    env.reg_write(JMM_REG_GATE_HOLD_ADVANCE, 0);
    env.reg_write(JMM_REG_GATE_CTRL, 32'h3);
    env.reg_read(JMM_REG_GATE_STATUS, value);
    check(value == 0, $sformatf("%s: GATE_STATUS %08h without the gate", test_name, value));
    frame = env.make_frame(ReleaseClass, 300, jmm_now() + 20);
    env.send(frame);
    env.drain(20000, {test_name, " traffic without the gate"});
    env.reg_read(JMM_REG_MM_STATUS, value);
    check(!value[6], $sformatf("%s: MM_STATUS %08h shows hold without the gate", test_name, value));
    check(frame.finished, $sformatf("%s: %s not sent without the gate", test_name, frame.describe()));
  endtask

  // Both walkers enter a hold entry at t in one cycle when no cycle has its
  // time in [t - advance, t).
  function bit same_cycle(longint t, int advance);
    return cycle_at(t - advance) == cycle_at(t);
  endfunction

  // A base from 'earliest' on. Advances of 1 and 2 ns put the first hold
  // entry after entry 0 where both walkers enter it in one cycle.
  function longint pick_base(jmm_gate_list list, int advance, longint earliest);
    longint first_hold = -1;
    foreach (list.op[i])
    if (i > 0 && list.op[i] == JMM_GCL_OP_HOLD && first_hold < 0) first_hold = entry_offset(list, i);
    if (advance == 1 || advance == 2) begin
      for (int d = 0; d < 256; d++) if (same_cycle(earliest + d + first_hold, advance)) return earliest + d;
      env.fail($sformatf("%s: no base puts both walkers on one cycle at advance %0d", test_name, advance));
    end
    return earliest + $urandom_range(255, 0);
  endfunction

  // ROUND
  // One list with one advance, from a disabled gate, run for a few cycles
  // with GATE_STATUS and MM_STATUS read without a break. With 'next', the
  // list changes to it in the third cycle, which then runs as long.
  task hold_round(jmm_gate_list list, int advance, string what, jmm_gate_list next = null);
    bit [31:0] value;
    bit [31:0] errors_before;
    bit [31:0] holds_before;
    bit [31:0] holds_after;
    longint first_count;
    longint last_count;
    longint stop_ns;
    longint disable_cycle;
    int rises;

    round_name = $sformatf("%s, advance %0d ns", what, advance);
    reads = 0;
    wrong = 0;
    same_cycle_holds = 0;
    edge_reads = '{0, 0};
    release_probes.delete();
    release_ends.delete();
    held_probes.delete();
    held_falls.delete();
    express_probes.delete();
    express_ends.delete();
    env.scoreboard.packets.delete();

    // Advance written with the gate off
    disable_gate();
    env.reg_write(JMM_REG_GATE_HOLD_ADVANCE, advance);
    env.reg_read(JMM_REG_GATE_HOLD_ADVANCE, value);
    check(value == advance, $sformatf("%s, %s: GATE_HOLD_ADVANCE reads %0d after a write of %0d",
                                      test_name, round_name, value, advance));
    fit.hold_advance = advance;

    // First list at a base more than G after the request
    list.base = pick_base(list, advance, now_ns() + 3000);
    write_list(list);
    env.reg_read(JMM_REG_CNT_GATE_CHANGE_ERRORS, errors_before);
    env.reg_write(JMM_REG_IRQ_STATUS, 32'h1 << JMM_IRQ_GATE_CHANGE);
    enable(AdminStates);
    hold_model = new(ptp);
    hold_model.hold_advance = advance;
    void'(hold_model.begin_segment(apb.complete_cycle + 1, AdminStates, 0));
    request();
    pending_from = request_cycle;
    round_from = request_cycle + 3;
    stop_ns = change_at + ListCycles * list.cycle_time + CountPoint;
    hold_model.change(list, change_at, stop_ns + list.cycle_time, 1);
    check(change_at == list.base, $sformatf("%s, %s: change at %0d ns for a base of %0d ns",
                                            test_name, round_name, change_at, list.base));
    start_cycle = cycle_at(change_at);
    switch_cycle = start_cycle;
    count_walkers(list, change_at, next == null ? stop_ns : change_at + 2 * list.cycle_time + SwitchPoint,
                  advance);
    place_probes(list, advance, next == null ? ListCycles : 2, 0);

    // Hold and gates read to the end of the last list cycle
    count_read(holds_before, first_count);
    sample_until(switch_cycle + 40);
    list_running(list, errors_before);
    if (next != null) begin
      sample_until(cycle_at(change_at + list.cycle_time));
      next.base = pick_base(next, advance, change_at + 2 * list.cycle_time + SwitchPoint);
      write_list(next);
      env.reg_write(JMM_REG_IRQ_STATUS, 32'h1 << JMM_IRQ_GATE_CHANGE);
      request();
      pending_from = request_cycle;
      stop_ns = change_at + ListCycles * next.cycle_time + CountPoint;
      hold_model.change(next, change_at, stop_ns + next.cycle_time, 0);
      check(change_at == next.base, $sformatf("%s, %s: change at %0d ns for a base of %0d ns",
                                              test_name, round_name, change_at, next.base));
      switch_cycle = cycle_at(change_at);
      count_walkers(next, change_at, stop_ns, advance);
      place_probes(next, advance, ListCycles, 1);
      sample_until(switch_cycle + 40);
      list_running(next, errors_before);
    end
    if (advance <= 2)
      check(same_cycle_holds > 0, $sformatf(
            "%s, %s: no hold entry is entered by both walkers in one cycle", test_name, round_name));
    else
      check(same_cycle_holds == 0, $sformatf(
            "%s, %s: %0d hold entries entered by both walkers in one cycle", test_name, round_name,
            same_cycle_holds));
    sample_until(cycle_at(stop_ns));
    count_read(holds_after, last_count);
    rises = hold_model.hold_rises(first_count, last_count);
    check(rises > 0, $sformatf("%s, %s: the list never raises hold", test_name, round_name));
    check(holds_after - holds_before == rises, $sformatf(
          "%s, %s: CNT_HOLD moved by %0d between cycles %0d and %0d, hold rises %0d times",
          test_name, round_name, holds_after - holds_before, first_count, last_count, rises));

    // Frames left over run out with the gate off
    disable_cycle = jmm_now() + 1;
    disable_gate();
    env.drain(40000, {test_name, " ", round_name});
    check_probes();
    check_starts(disable_cycle);

    $display("%s, %s: base %0d ns, %0d hold entries entered by both walkers in one cycle, %0d status reads (%0d wrong), CNT_HOLD +%0d for %0d rises, %0d release, %0d held and %0d express probes",
             test_name, round_name, list.base, same_cycle_holds, reads, wrong,
             holds_after - holds_before, rises, release_probes.size(), held_probes.size(),
             express_probes.size());
    rounds++;
    total_reads += reads;
    total_wrong += wrong;
    total_edges[0] += edge_reads[0];
    total_edges[1] += edge_reads[1];
    same_cycle_total += same_cycle_holds;
  endtask

  // Hold entries of a list started at t0 that both walkers enter in one cycle before t1
  function void count_walkers(jmm_gate_list list, longint t0, longint t1, int advance);
    for (longint start = t0; start < t1; start += list.cycle_time)
    foreach (list.op[i])
    if (list.op[i] == JMM_GCL_OP_HOLD && start + entry_offset(list, i) < t1 &&
        same_cycle(start + entry_offset(list, i), advance))
      same_cycle_holds++;
  endfunction

  // Set-up: the list took effect as a first list, with no change error
  task list_running(jmm_gate_list list, bit [31:0] errors_before);
    bit [31:0] value;
    env.reg_read(JMM_REG_GATE_STATUS, value);
    check(value[1:0] == 2'b10, $sformatf("%s, %s: GATE_STATUS %08h after the list start",
                                         test_name, round_name, value));
    env.reg_read(JMM_REG_GATE_OPER_LEN, value);
    check(value == list.length(), $sformatf("%s, %s: GATE_OPER_LEN %0d, %0d written",
                                            test_name, round_name, value, list.length()));
    env.reg_read(JMM_REG_GATE_OPER_CYCLE, value);
    check(value == list.cycle_time, $sformatf("%s, %s: GATE_OPER_CYCLE %0d, %0d written",
                                              test_name, round_name, value, list.cycle_time));
    env.reg_read(JMM_REG_IRQ_STATUS, value);
    check(value[JMM_IRQ_GATE_CHANGE], $sformatf("%s, %s: IRQ_STATUS %08h after the list start",
                                                test_name, round_name, value));
    env.reg_read(JMM_REG_CNT_GATE_CHANGE_ERRORS, value);
    check(value == errors_before, $sformatf("%s, %s: CNT_GATE_CHANGE_ERRORS moved from %0d to %0d",
                                            test_name, round_name, errors_before, value));
  endtask

  // PROBES
  // A preemptable frame in every long release entry, an express frame in
  // every long hold entry, and with an advance of 100 ns or more a short
  // preemptable frame that still fits but is presented after hold rises.
  task place_probes(jmm_gate_list list, int advance, int cycles, bit after_change);
    int entries = list.length();
    for (int k = 0; k < cycles; k++) begin
      longint cycle_start = change_at + k * list.cycle_time;
      for (int i = 0; i < entries; i++) begin
        longint t = cycle_start + entry_offset(list, i);
        longint t_end = t + list.interval[i];
        int previous = (i + entries - 1) % entries;
        if (list.op[i] == JMM_GCL_OP_RELEASE && list.gates[i][ReleaseClass] && list.interval[i] >= 1000)
        begin
          jmm_fit_probe p;
          p = probe(ReleaseClass, $urandom_range(600, 60), cycle_at(t + 200), 1,
                    $sformatf("%s, release entry %0d", round_name, i));
          release_probes.push_back(p);
          release_ends.push_back(cycle_at(t_end));
        end
        if (list.op[i] == JMM_GCL_OP_HOLD && list.gates[i][ExpressClass] && list.interval[i] >= 300)
        begin
          jmm_fit_probe p;
          p = probe(ExpressClass, $urandom_range(200, 60), cycle_at(t + 100), 1,
                    $sformatf("%s, hold entry %0d", round_name, i));
          express_probes.push_back(p);
          express_ends.push_back(cycle_at(t_end));
        end
        if (list.op[i] == JMM_GCL_OP_HOLD && advance >= 100 && !(after_change && k == 0 && i == 0) &&
            list.op[previous] != JMM_GCL_OP_HOLD &&
            list.gates[previous][HeldClass] && !list.gates[i][HeldClass] &&
            list.interval[previous] >= advance + 600)
          held_probe(t, advance, i);
      end
    end
  endtask

  // 60 octets presented 6 cycles after hold rises, fitting before the hold
  // entry closes its class
  task held_probe(longint t, int advance, int index);
    longint rise = cycle_at(t - advance) + 1;
    longint head = rise + 6;
    longint fall = head;
    jmm_fit_probe p;
    while (hold_model.hold_at(fall) != 0 && fall < head + 200_000) fall++;
    check(hold_model.hold_at(head) == 1 && fit.eligible(HeldClass, 60, head), $sformatf(
          "%s, %s: a frame presented in cycle %0d is not held and fitting (hold %0d)",
          test_name, round_name, head, hold_model.hold_at(head)));
    p = probe(HeldClass, 60, head, 0, $sformatf("%s, after hold rises for entry %0d", round_name, index));
    held_probes.push_back(p);
    held_falls.push_back(fall);
  endtask

  // A release probe starts in its own entry, a held one only after hold
  // falls, and an express one inside its hold entry.
  function void check_probes();
    foreach (release_probes[i]) begin
      jmm_frame f = release_probes[i].frame;
      if (f.wire_start_cycle < 0 || f.wire_start_cycle >= release_ends[i])
        env.fail($sformatf("%s: %s has its /S/ in cycle %0d, its release entry ends in cycle %0d",
                           test_name, probe_text(release_probes[i]), f.wire_start_cycle,
                           release_ends[i]));
    end
    foreach (held_probes[i]) begin
      jmm_frame f = held_probes[i].frame;
      if (f.wire_start_cycle <= held_falls[i] + 1)
        env.fail($sformatf("%s: %s has its /S/ in cycle %0d, hold falls in cycle %0d", test_name,
                           probe_text(held_probes[i]), f.wire_start_cycle, held_falls[i]));
    end
    foreach (express_probes[i]) begin
      jmm_frame f = express_probes[i].frame;
      if (f.wire_start_cycle < 0 || f.wire_start_cycle >= express_ends[i])
        env.fail($sformatf("%s: %s has its /S/ in cycle %0d, its hold entry ends in cycle %0d",
                           test_name, probe_text(express_probes[i]), f.wire_start_cycle,
                           express_ends[i]));
    end
  endfunction

  // No mPacket but an express one starts while hold is asserted. Hold reaches
  // the merge within 3 cycles and a header is placed 4 or 5 cycles before its
  // /S/, so a start needs hold low somewhere in the StartReach cycles before it.
  function void check_starts(longint disable_cycle);
    foreach (env.scoreboard.packets[i]) begin
      jmm_mpacket p = env.scoreboard.packets[i];
      bit held = 1;
      if (p.kind == jmm_mpacket::KIND_EXPRESS || p.start_cycle <= round_from + StartReach ||
          p.start_cycle >= disable_cycle)
        continue;
      starts_checked++;
      for (longint c = p.start_cycle - StartReach; c <= p.start_cycle - 2; c++)
      if (hold_model.hold_at(c) != 1) held = 0;
      if (held)
        env.fail($sformatf("%s, %s: %s in cycle %0d, hold asserted from cycle %0d on", test_name,
                           round_name, p.describe(), p.start_cycle, p.start_cycle - StartReach));
    end
  endfunction

  // STATUS READS
  // GATE_STATUS and, every fifth read, MM_STATUS, each held against the
  // model in the first cycle of its access phase
  task sample_until(longint stop_cycle);
    int turn = 0;
    while (jmm_now() < stop_cycle) begin
      bit [31:0] value;
      longint a;
      int hold;
      int index;
      bit mm;
      mm = turn++ % 5 == 4;
      env.reg_read(mm ? JMM_REG_MM_STATUS : JMM_REG_GATE_STATUS, value);
      a = apb.access_cycle;
      if (a <= round_from) continue;
      hold = hold_model.hold_at(a);
      reads++;
      if (hold >= 0 && hold != hold_model.hold_at(a - 1)) edge_reads[hold]++;
      index = hold_model.index_at(a);
      if (mm) begin
        if (hold >= 0 && value[6] != hold[0])
          wrong_read("MM_STATUS", value, a, $sformatf("hold %0d expected", hold));
        continue;
      end
      if ((hold >= 0 && value[3] != hold[0]) || value[15:8] != hold_model.gates_at(a))
        wrong_read("GATE_STATUS", value, a, $sformatf(
                   "hold %0d and gates %02h expected", hold, hold_model.gates_at(a)));
      else if (a > start_cycle && index >= 0 && value[23:16] != 8'(index))
        wrong_read("GATE_STATUS", value, a, $sformatf("entry %0d expected", index));
      else if ((a <= start_cycle || a > start_cycle + 4) && value[1] != (a > start_cycle))
        wrong_read("GATE_STATUS", value, a, $sformatf("[1] %0d expected", a > start_cycle));
      else if ((a <= switch_cycle || a > switch_cycle + 4) && a > pending_from + 2 &&
               value[0] != (a <= switch_cycle))
        wrong_read("GATE_STATUS", value, a, $sformatf("[0] %0d expected", a <= switch_cycle));
      else if (value[2])
        wrong_read("GATE_STATUS", value, a, "[2] 0 expected, no time step");
    end
  endtask

  function void wrong_read(string source, bit [31:0] value, longint a, string expected);
    wrong++;
    if (wrong <= 4)
      env.fail($sformatf("%s, %s: %s %08h read in cycle %0d (%0d ns, entry %0d in force): %s",
                         test_name, round_name, source, value, a, fit.ns(a),
                         hold_model.index_at(a), expected));
  endfunction

  // CNT_HOLD read with no hold edge within 12 cycles, so the cycle the
  // counter is sampled in does not matter
  task count_read(output bit [31:0] value, output longint cycle);
    int level;
    env.reg_read(JMM_REG_CNT_HOLD, value);
    cycle = apb.access_cycle;
    level = hold_model.hold_at(cycle - 12);
    for (longint c = cycle - 12; c <= cycle + 12; c++)
    if (hold_model.hold_at(c) != level || level < 0) begin
      env.fail($sformatf("%s, %s: CNT_HOLD read in cycle %0d next to a hold edge", test_name,
                         round_name, cycle));
      break;
    end
  endtask
endclass
