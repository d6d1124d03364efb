class jmm_gate_change_tests extends jmm_gate_fit_tests;
  localparam longint RunningBase = 5020;
  localparam longint RestartNs = 20220;
  localparam longint StepNs = 3851;
  localparam longint NearWait = 3650;  // restart less the time after the step
  localparam longint FarWait = 8000;  // restart more than M after the computation
  localparam int Lead = 94;  // request completion to walker entry
  localparam int Slip = 5;
  localparam int Access = 3;  // cycles from an APB call to its completion
  localparam int GateWalker = 0;
  localparam int HoldWalker = 1;
  localparam int LookaheadWalker = 2;

  int rounds;
  longint start_ns = 300;  // time set at the start of a round
  longint entries[3];  // c_e of each walker's restart time in the last round
  int late_switches;  // rounds whose pending bit did not clear by c_e + 5

  function new(jmm_tx_env env);
    super.new(env);
  endfunction

  static function bit has_test(string name);
    return name inside {"gate_change_at_restart_entry", "gate_change_at_hold_restart_entry",
                        "gate_change_at_lookahead_restart_entry"};
  endfunction

  task run(string name);
    bit [31:0] caps;
    env.reg_read(JMM_REG_CAPS, caps);
    has_gate = caps[JMM_CAPS_GATE_BIT];
    fit.gate_built = has_gate;
    test_name = name;
    if (!has_gate) begin
      $display("%s: skipped, the gate is not built (CAPS %08h) and the test needs a running list",
               name, caps);
      return;
    end
    env.scoreboard.max_errors_shown = 60;
    watch_status = 1;
    fork
      observe();
    join_none
    anchor_time();
    env.configure(8'hE0, 1, 0);
    case (name)
      "gate_change_at_restart_entry": restart_entry();
      "gate_change_at_hold_restart_entry": hold_restart_entry();
      "gate_change_at_lookahead_restart_entry": lookahead_restart_entry();
      default: env.fail($sformatf("no test named %s", name));
    endcase
    $display("%s: %0d rounds, %0d with the change still pending in c_e + 5", test_name, rounds,
             late_switches);
    finish();
  endtask

  // LISTS
  function jmm_gate_list running_list();
    jmm_gate_list list = make_list(RunningBase, 7600);
    list.add(8'hBF, JMM_GCL_OP_RELEASE, 2200);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 1500);
    list.add(8'hFF, JMM_GCL_OP_RELEASE, 2600);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 1300);
    return list;
  endfunction

  function jmm_gate_list changed_list(longint base);
    jmm_gate_list list = make_list(base, 5900);
    list.add(8'h7F, JMM_GCL_OP_RELEASE, 1700);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 1200);
    list.add(8'h9F, JMM_GCL_OP_RELEASE, 2100);
    list.add(8'hE0, JMM_GCL_OP_HOLD, 900);
    return list;
  endfunction

  // Entry of a list in force at time t, counted from a cycle start
  static function int entry_at(jmm_gate_list list, longint start, longint t);
    longint into = (t - start) % list.cycle_time;
    for (int i = 0; i < list.length(); i++) begin
      if (into < list.interval[i]) return i;
      into -= list.interval[i];
    end
    return list.length() - 1;
  endfunction

  // TESTS
  // A running list is restarted after a TIME_OFFSET step, and a change is
  // requested so that its change time is computed as one walker enters the
  // restarted list: the gate walker in c_e of the restart time, the hold
  // walker HOLD_ADVANCE earlier, and the lookahead walker M earlier when the
  // restart lies more than M ahead. The request completes from 89 to 99
  // cycles before that cycle, since its computation takes 92.

  // Gate walker. The base at the restart is an error and puts t_ch one cycle
  // later; a base 3000 ns after the restart is t_ch itself. The lookahead
  // walker also starts here when it learns of the restart less than M ahead.
  task restart_entry();
    for (int slip = -Slip; slip <= Slip; slip++)
      restart_round(GateWalker, 150, 0, NearWait, Lead + slip, RestartNs + 5900, 1);
    for (int slip = -Slip; slip <= Slip; slip++)
      restart_round(GateWalker, 150, 3000, NearWait, Lead + slip, RestartNs + 3000, 0);
  endtask

  // Hold walker. First a request 153 cycles before c_e of the restart, with
  // the time set 1 ns later so that the hold walker's entry lies 59 cycles
  // ahead of the gate walker's rather than 58, then sweeps for two advances.
  task hold_restart_entry();
    int advances[2] = '{150, 255};
    start_ns = 301;
    restart_round(GateWalker, 150, 0, NearWait, 153, RestartNs + 5900, 1);
    check(entries[HoldWalker] - request_cycle == Lead, $sformatf(
          "%s: set-up: request %0d cycles before the hold walker's entry, %0d expected", test_name,
          entries[HoldWalker] - request_cycle, Lead));
    start_ns = 300;
    foreach (advances[k]) begin
      for (int slip = -Slip; slip <= Slip; slip++)
        restart_round(HoldWalker, advances[k], 0, NearWait, Lead + slip, RestartNs + 5900, 1);
      for (int slip = -Slip; slip <= Slip; slip++)
        restart_round(HoldWalker, advances[k], 3000, NearWait, Lead + slip, RestartNs + 3000, 0);
    end
  endtask

  // Lookahead walker, with the restart 8000 ns after the step so that its
  // time is known more than M ahead. Base at the restart, where the change
  // replaces it, and 3000 ns after it.
  task lookahead_restart_entry();
    for (int slip = -Slip; slip <= Slip; slip++)
      restart_round(LookaheadWalker, 150, 0, FarWait, Lead + slip, RestartNs, 0);
    for (int slip = -Slip; slip <= Slip; slip++)
      restart_round(LookaheadWalker, 150, 3000, FarWait, Lead + slip, RestartNs + 3000, 0);
  endtask

  // ONE ROUND
  // The time is set, the step lands 'restart_wait' ns before the restart and
  // the request completes 'lead' cycles before the walker's entry.
  task restart_round(int walker, int hold_advance, longint base_shift, longint restart_wait,
                     int lead, longint expected_change, bit expected_error);
    string names[3] = '{"gate", "hold", "lookahead"};
    jmm_gate_list running = running_list();
    jmm_gate_list list;
    longint step_cycle;
    longint entry;
    longint target;
    bit [31:0] value;
    bit [31:0] errors_before;
    string what;
    longint restart;
    int wrong_before = status_wrong;
    jmm_fit_probe probes_of_round[$];
    rounds++;

    // first list at RunningBase
    if (enabled) disable_gate();
    env.reg_write(JMM_REG_GATE_HOLD_ADVANCE, hold_advance);
    fit.hold_advance = hold_advance;
    set_time(start_ns);
    write_list(running);
    enable(8'hFF);
    request();
    check(change_at == RunningBase, $sformatf("%s: first list at %0d ns, %0d ns expected",
                                              test_name, change_at, RunningBase));

    // offset step, the list waits for its restart
    while (fit.ns(jmm_now() + 7) + StepNs < RestartNs - restart_wait) env.cycles(1);
    offset_step(StepNs);
    step_cycle = apb.complete_cycle + 5;
    check(restart_at == RestartNs, $sformatf(
          "%s: set-up: restart at %0d ns after the step to %0d ns, %0d ns expected", test_name,
          restart_at, fit.ns(step_cycle), RestartNs));

    // administrative list during the wait
    while (jmm_now() < step_cycle + 100) env.cycles(1);
    write_admin_states(8'h46);
    list = changed_list(RestartNs + base_shift);
    write_list(list);

    // request completing 'lead' cycles before the walker enters the restarted list
    restart = restart_at;
    entries[GateWalker] = cycle_at(restart);
    entries[HoldWalker] = cycle_at(restart - hold_advance);
    entries[LookaheadWalker] = cycle_at(restart - Lookahead);
    entry = entries[walker];
    target = entry - lead;
    env.reg_read(JMM_REG_CNT_GATE_CHANGE_ERRORS, errors_before);
    env.reg_write(JMM_REG_IRQ_STATUS, (32'h1 << JMM_IRQ_GATE_CHANGE) | (32'h1 << JMM_IRQ_GATE_ERROR));
    check(jmm_now() <= target - Access, $sformatf(
          "%s: set-up: request due in cycle %0d, already cycle %0d", test_name, target, jmm_now()));
    while (jmm_now() < target - Access) env.cycles(1);
    request();
    what = $sformatf(
        "round %0d: %s walker entry in cycle %0d, request completed in cycle %0d (%0d before), HOLD_ADVANCE %0d, base %0d ns, t_ch %0d ns",
        rounds, names[walker], entry, request_cycle, entry - request_cycle, hold_advance,
        list.base, change_at);
    $display("%s: %s, step in cycle %0d to %0d ns, restart at %0d ns, c_e of the restart for the gate, hold and lookahead walker %0d, %0d and %0d, c_e of t_ch %0d",
             test_name, what, step_cycle, fit.ns(step_cycle), restart, entries[GateWalker],
             entries[HoldWalker], entries[LookaheadWalker], cycle_at(change_at));
    check(request_cycle == target, $sformatf("%s: set-up: request completed in cycle %0d, not %0d",
                                             test_name, request_cycle, target));

    // set-up: a waiting restart, and t_ch and the error from the formula
    env.reg_read(JMM_REG_GATE_STATUS, value);
    check(value[2:0] == 3'b111, $sformatf(
          "%s: set-up: GATE_STATUS %08h read in cycle %0d after the request, restart waiting and change pending expected (%s)",
          test_name, value, apb.access_cycle, what));
    check(change_at == expected_change &&
          jmm_gate_model::change_error(request_ns, list.base, 1) == expected_error, $sformatf(
          "%s: set-up: T_req %0d ns gives t_ch %0d ns and error %0d, the case needs %0d ns and %0d",
          test_name, request_ns, change_at, jmm_gate_model::change_error(request_ns, list.base, 1),
          expected_change, expected_error));

    // frames that the new list treats otherwise than the old one
    probes_of_round.push_back(probe(0, 200, cycle_at(change_at + 100), 1,
                                    "class 0 open in the new entry 0"));
    probes_of_round.push_back(probe(7, 200, cycle_at(change_at + 300), 1,
                                    "class 7 closed by the new entry 0"));
    probes_of_round.push_back(probe(
                              5, 1500,
                              cycle_at(change_at + list.interval[0] + list.interval[1] - 31 -
                                       jmm_gate_model::wire_ns(1500) + 8), 1,
                              "class 5, 8 ns too long for the new entry 1"));

    watch_switch(running, list, expected_error, errors_before, what);
    foreach (probes_of_round[i]) wait_probe(probes_of_round[i]);
    check(status_wrong == wrong_before, $sformatf(
          "%s: %0d GATE_STATUS reads disagreed with the gates or hold of the model (%s)", test_name,
          status_wrong - wrong_before, what));
  endtask

  // THE SWITCH AND THE NEW LIST
  task watch_switch(jmm_gate_list old_list, jmm_gate_list list, bit expected_error,
                    bit [31:0] errors_before, string what);
    longint c_e = cycle_at(change_at);
    longint t_change = change_at;
    longint cleared = -1;
    longint access[$];
    bit [31:0] status[$];
    bit [31:0] value;
    bit [31:0] words[3];
    bit err;

    // change time shown from w + 96
    while (jmm_now() + 2 < request_cycle + 96) env.cycles(1);
    env.reg_read(JMM_REG_GATE_CHANGE_NS, words[0]);
    env.reg_read(JMM_REG_GATE_CHANGE_SL, words[1]);
    env.reg_read(JMM_REG_GATE_CHANGE_SH, words[2]);
    check({words[2][15:0], words[1]} * Second + words[0][29:0] == t_change, $sformatf(
          "%s: GATE_CHANGE_* %0d s %0d ns, t_ch %0d ns expected (%s)", test_name,
          {words[2][15:0], words[1]}, words[0][29:0], t_change, what));

    // pending until c_e
    while (jmm_now() + Access <= c_e - 40) step_watch();
    env.reg_read(JMM_REG_IRQ_STATUS, value);
    check(!value[JMM_IRQ_GATE_CHANGE], $sformatf(
          "%s: IRQ_STATUS %08h in cycle %0d, before the switch (%s)", test_name, value,
          apb.access_cycle, what));
    while (jmm_now() + 2 * Access <= c_e - Access) record_status(access, status);
    while (jmm_now() < c_e - Access) env.cycles(1);
    apb.write(JMM_REG_GATE_ADMIN_LEN, list.length(), err);
    check(err && apb.complete_cycle == c_e, $sformatf(
          "%s: GATE_ADMIN_LEN write completing in cycle %0d (c_e %0d) answered with PSLVERR %0d, refused expected (%s)",
          test_name, apb.complete_cycle, c_e, err, what));
    // In odd rounds the first write after c_e + 4 goes to the new
    // administrative bank, in even rounds GATE_STATUS is read in c_e + 5.
    if (rounds % 2 == 0) begin
      record_status(access, status);
      record_status(access, status);
    end else while (jmm_now() < c_e + 5 - Access) env.cycles(1);
    apb.write(JMM_REG_GCL_BASE, {22'd0, 2'(old_list.op[0]), old_list.gates[0]}, err);
    check(!err && (rounds % 2 == 0 || apb.complete_cycle == c_e + 5), $sformatf(
          "%s: list write completing in cycle %0d (c_e + %0d) answered with PSLVERR %0d, accepted expected (%s)",
          test_name, apb.complete_cycle, apb.complete_cycle - c_e, err, what));
    repeat (6) record_status(access, status);

    // pending bit 1 up to c_e + 1 and 0 from c_e + 5, states of the new list
    foreach (access[i]) begin
      longint a = access[i];
      bit [31:0] v = status[i];
      if (!v[0] && cleared < 0) cleared = a;
      if (a <= c_e + 1 && !v[0])
        env.fail($sformatf("%s: GATE_STATUS %08h in cycle %0d, pending until c_e + 1 = %0d (%s)",
                           test_name, v, a, c_e + 1, what));
      if (a >= c_e + 5 && v[2:0] != 3'b010)
        env.fail($sformatf(
                 "%s: GATE_STATUS %08h in cycle %0d (c_e + %0d), the switch in c_e + 1 to c_e + 4 leaves bits 2:0 at 010 (%s)",
                 test_name, v, a, a - c_e, what));
      if (fit.checked(a) && v[15:8] != fit.gates_at(a))
        env.fail($sformatf("%s: GATE_STATUS %08h in cycle %0d (c_e + %0d), gates %02h expected (%s)",
                           test_name, v, a, a - c_e, fit.gates_at(a), what));
      if (a >= c_e + 5 && v[23:16] != entry_at(list, t_change, fit.ns(a - 1)))
        env.fail($sformatf("%s: GATE_STATUS %08h in cycle %0d (c_e + %0d), entry %0d expected (%s)",
                           test_name, v, a, a - c_e, entry_at(list, t_change, fit.ns(a - 1)), what));
    end
    if (!status[$][0]) begin
      $display("%s: pending bit read 0 first in cycle %0d (c_e + %0d)", test_name, cleared,
               cleared - c_e);
    end else begin
      // how long it stays pending
      late_switches++;
      value = status[$];
      while (value[0] && jmm_now() < c_e + 3000) begin
        env.reg_read(JMM_REG_GATE_STATUS, value);
      end
      env.fail($sformatf("%s: GATE_STATUS %08h in cycle %0d (c_e + %0d), change still pending (%s)",
                         test_name, value, apb.access_cycle, apb.access_cycle - c_e, what));
    end

    // interrupt, error count and operational values
    env.reg_read(JMM_REG_IRQ_STATUS, value);
    check(value[JMM_IRQ_GATE_CHANGE] && value[JMM_IRQ_GATE_ERROR] == expected_error, $sformatf(
          "%s: IRQ_STATUS %08h after the switch, bit 2 set and bit 3 = %0d expected (%s)",
          test_name, value, expected_error, what));
    env.reg_read(JMM_REG_CNT_GATE_CHANGE_ERRORS, value);
    check(value - errors_before == expected_error, $sformatf(
          "%s: CNT_GATE_CHANGE_ERRORS moved from %0d to %0d, %0d error expected (%s)", test_name,
          errors_before, value, expected_error, what));
    oper_check(list, what);

    // the new administrative bank holds the old list and takes writes
    for (int i = 0; i < old_list.length(); i++) begin
      apb.read(JMM_REG_GCL_BASE + 12'(8 * i), words[0], err);
      apb.read(JMM_REG_GCL_BASE + 12'(8 * i + 4), words[1], err);
      check(words[0][9:0] == {2'(old_list.op[i]), old_list.gates[i]} &&
            words[1] == old_list.interval[i], $sformatf(
            "%s: administrative entry %0d reads %03h/%0d after the switch, old entry %03h/%0d expected (%s)",
            test_name, i, words[0][9:0], words[1], {2'(old_list.op[i]), old_list.gates[i]},
            old_list.interval[i], what));
    end
    apb.write(JMM_REG_GCL_BASE + 12'(8 * 3 + 4), 32'd1234, err);
    apb.read(JMM_REG_GCL_BASE + 12'(8 * 3 + 4), words[0], err);
    check(words[0] == 1234, $sformatf(
          "%s: administrative entry 3 interval reads %0d after a write of 1234 (%s)", test_name,
          words[0], what));
    apb.write(JMM_REG_GATE_ADMIN_CYCLE, 32'(old_list.cycle_time), err);
    check(!err, $sformatf("%s: GATE_ADMIN_CYCLE write after the switch refused (%s)", test_name,
                          what));

    // one cycle of the new list, entry by entry
    for (int i = 0; i < list.length(); i++) begin
      longint middle = t_change + list.cycle_time;
      for (int k = 0; k < i; k++) middle += list.interval[k];
      middle += list.interval[i] / 2;
      wait_ns(middle);
      env.reg_read(JMM_REG_GATE_STATUS, value);
      check(value[23:16] == i && value[15:8] == list.gates[i], $sformatf(
            "%s: GATE_STATUS %08h in cycle %0d (%0d ns), entry %0d with gates %02h expected (%s)",
            test_name, value, apb.access_cycle, fit.ns(apb.access_cycle), i, list.gates[i], what));
    end
  endtask

  task record_status(ref longint access[$], ref bit [31:0] status[$]);
    bit [31:0] value;
    env.reg_read(JMM_REG_GATE_STATUS, value);
    access.push_back(apb.access_cycle);
    status.push_back(value);
  endtask

  task oper_check(jmm_gate_list list, string what);
    bit [31:0] words[5];
    env.reg_read(JMM_REG_GATE_OPER_LEN, words[0]);
    env.reg_read(JMM_REG_GATE_OPER_CYCLE, words[1]);
    env.reg_read(JMM_REG_GATE_OPER_BASE_NS, words[2]);
    env.reg_read(JMM_REG_GATE_OPER_BASE_SL, words[3]);
    env.reg_read(JMM_REG_GATE_OPER_BASE_SH, words[4]);
    check(words[0] == list.length() && words[1] == list.cycle_time &&
          words[2] == list.base % Second && words[3] == list.base / Second && words[4] == 0,
          $sformatf(
          "%s: GATE_OPER_* %0d, %0d ns, %0d ns, %0d s, %0d s after the switch, %0d, %0d ns, base %0d ns expected (%s)",
          test_name, words[0], words[1], words[2], words[3], words[4], list.length(),
          list.cycle_time, list.base, what));
  endtask
endclass
