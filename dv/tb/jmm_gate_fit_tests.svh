class jmm_gate_fit_tests;
  jmm_tx_env     env;
  jmm_apb_bfm    apb;
  jmm_time_model clock;
  jmm_fit_model  fit;
  bit            has_gate;
  string         test_name;

  localparam longint Guard = 1024;
  localparam longint Lookahead = 5300;
  localparam longint Second = 1_000_000_000;

  // OPERATIONAL STATE AS THE TEST SET IT UP
  jmm_gate_list oper;  // running list, null before the first
  jmm_gate_list admin;
  jmm_gate_list pending_list;
  bit [7:0] admin_states = 8'hFF;
  bit enabled;
  longint change_at = -1;
  longint restart_at = -1;  // first list start after the last time step
  longint request_cycle = -1;
  longint request_ns = -1;  // T_req of the last request

  // PROBES AND RESULTS
  jmm_fit_probe probes[$];
  int next_unjudged;
  int refused_first;  // lone probes not eligible when presented
  int taken_first;  // lone probes eligible when presented
  int computed_waits;  // lone probes eligible from the end of a computation
  int waits_checked;
  longint wait_worst;
  int status_reads;
  int status_wrong;
  bit watch_status;  // GATE_STATUS read against the model while probes wait
  bit expect_refusals = 1;  // some lone probes must wait

  function new(jmm_tx_env env);
    this.env = env;
    apb = env.rx_env.apb;
    clock = new();
    fit = new(clock);
  endfunction

  static function bit has_test(string name);
    return name inside {"gate_fit_early_list", "gate_fit_change_near", "gate_fit_restart_close",
                        "gate_fit_step_compute", "express_wait_fit_lost"};
  endfunction

  task run(string name);
    bit [31:0] caps;
    env.reg_read(JMM_REG_CAPS, caps);
    has_gate = caps[JMM_CAPS_GATE_BIT];
    fit.gate_built = has_gate;
    test_name = name;
    env.scoreboard.max_errors_shown = 60;
    if (!has_gate) $display("%s: gate not built, every frame must be taken when presented", name);
    fork
      observe();
    join_none
    case (name)
      "gate_fit_early_list": early_list();
      "gate_fit_change_near": change_near();
      "gate_fit_restart_close": restart_close();
      "gate_fit_step_compute": step_compute();
      "express_wait_fit_lost": fit_lost();
      default: env.fail($sformatf("no test named %s", name));
    endcase
    finish();
  endtask

  function void check(bit condition, string text);
    if (!condition) env.fail(text);
  endfunction

  function longint now_ns();
    return fit.ns(jmm_now());
  endfunction

  function longint cycle_at(longint t);
    return fit.first_cycle(t, jmm_now());
  endfunction

  task wait_ns(longint t);
    while (now_ns() < t) step_watch();
    settle(jmm_now());
  endtask

  // TIME
  // The time since reset, from a snapshot
  task anchor_time();
    bit [31:0] words[4];
    longint cycle;
    env.reg_write(JMM_REG_TIME_CTRL, 32'h1 << JMM_TIME_CTRL_SNAP_BIT);
    cycle = apb.complete_cycle + 1;
    env.reg_read(JMM_REG_TIME_SNAP_FRAC, words[0]);
    env.reg_read(JMM_REG_TIME_SNAP_NS, words[1]);
    env.reg_read(JMM_REG_TIME_SNAP_SL, words[2]);
    env.reg_read(JMM_REG_TIME_SNAP_SH, words[3]);
    clock.set(cycle, {words[3][15:0], words[2]}, words[1][29:0], words[0]);
  endtask

  task set_time(longint total);
    longint seconds = total / Second;
    env.reg_write(JMM_REG_TIME_SET_FRAC, 0);
    env.reg_write(JMM_REG_TIME_SET_NS, 32'(total % Second));
    env.reg_write(JMM_REG_TIME_SET_SL, 32'(seconds));
    env.reg_write(JMM_REG_TIME_SET_SH, 32'(seconds >> 32));
    env.reg_write(JMM_REG_TIME_CTRL, 32'h1 << JMM_TIME_CTRL_SET_BIT);
    clock.set(apb.complete_cycle + 2, 48'(seconds), 30'(total % Second), 0);
    after_step(apb.complete_cycle + 2);
  endtask

  task offset_step(longint offset);
    env.reg_write(JMM_REG_TIME_OFFSET, 32'(offset));
    clock.step(apb.complete_cycle + 4, int'(offset));
    after_step(apb.complete_cycle + 5);
  endtask

  // GATE
  function jmm_gate_list make_list(longint base, longint cycle_time);
    jmm_gate_list list = new();
    list.base = base;
    list.cycle_time = cycle_time;
    return list;
  endfunction

  // Consecutive entries open disjoint classes, the wrap included, so every
  // entry start closes every class open before it and the end of an entry
  // is always the next close of its classes.
  function jmm_gate_list random_list(longint base, bit [7:0] pool, bit [7:0] first_pool,
                                     int entries);
    jmm_gate_list list = make_list(base, 0);
    bit [7:0] previous = 0;
    for (int i = 0; i < entries; i++) begin
      bit [7:0] allowed = (i == 0 ? first_pool : pool) & ~previous;
      bit [7:0] mask;
      longint interval = $urandom_range(1500, 600);  // a frame of 1514 octets fits in every entry
      if (i == entries - 1) allowed &= ~list.gates[0];
      mask = allowed & 8'($urandom);
      if (mask == 0) mask = allowed & -allowed;
      list.add(mask, $urandom_range(2, 0), interval);
      list.cycle_time += interval;
      previous = mask;
    end
    return list;
  endfunction

  function bit [7:0] union_of(jmm_gate_list list);
    bit [7:0] all = 0;
    foreach (list.gates[i]) all |= list.gates[i];
    return all;
  endfunction

  function string list_text(jmm_gate_list list);
    string text = "";
    foreach (list.gates[i]) text = {text, $sformatf(" %02h/%0d", list.gates[i], list.interval[i])};
    return $sformatf("{%s } cycle %0d ns base %0d ns", text, list.cycle_time, list.base);
  endfunction

  task write_list(jmm_gate_list list);
    for (int i = 0; i < list.length(); i++) begin
      env.reg_write(JMM_REG_GCL_BASE + 12'(8 * i), {22'd0, 2'(list.op[i]), list.gates[i]});
      env.reg_write(JMM_REG_GCL_BASE + 12'(8 * i + 4), 32'(list.interval[i]));
    end
    env.reg_write(JMM_REG_GATE_ADMIN_LEN, list.length());
    env.reg_write(JMM_REG_GATE_ADMIN_CYCLE, 32'(list.cycle_time));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_NS, 32'(list.base % Second));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_SL, 32'(list.base / Second));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_SH, 32'((list.base / Second) >> 32));
    admin = list;
  endtask

  task enable(bit [7:0] states);
    env.reg_write(JMM_REG_GATE_ADMIN_STATES, states);
    admin_states = states;
    env.reg_write(JMM_REG_GATE_CTRL, 32'h1);
    enabled = 1;
    void'(fit.begin_segment(apb.complete_cycle + 1, states));
    fit.loose(apb.complete_cycle - 1, apb.complete_cycle + 4);
  endtask

  task disable_gate();
    env.reg_write(JMM_REG_GATE_CTRL, 32'h0);
    void'(fit.begin_segment(apb.complete_cycle + 1, 8'hFF));
    fit.loose(apb.complete_cycle - 1, apb.complete_cycle + 4);
    oper = null;
    pending_list = null;
    change_at = -1;
    restart_at = -1;
    enabled = 0;
  endtask

  // GATE_ADMIN_STATES, which are the gates before the first list and while a
  // list waits for its restart
  task write_admin_states(bit [7:0] states);
    bit waiting;
    settle(jmm_now());
    waiting = enabled && (oper == null || (restart_at >= 0 && now_ns() < restart_at - 20));
    env.reg_write(JMM_REG_GATE_ADMIN_STATES, states);
    admin_states = states;
    if (waiting) begin
      fit.restate(apb.complete_cycle + 1, states);
      fit.loose(apb.complete_cycle - 1, apb.complete_cycle + 4);
    end
  endtask

  function void settle(longint cycle);
    if (pending_list == null || fit.ns(cycle - 1) < change_at) return;
    oper = pending_list;
    pending_list = null;
    change_at = -1;
  endfunction

  task request();
    env.reg_write(JMM_REG_GATE_CTRL, 32'h3);
    request_cycle = apb.complete_cycle;
    settle(request_cycle);
    request_ns = fit.ns(request_cycle + 1);
    change_at = jmm_gate_model::change_time(request_ns, admin.base, admin.cycle_time);
    fit.computing(request_cycle + 1, Guard);
    fit.change(admin, change_at, oper == null);
    pending_list = admin;
    if (restart_at >= 0 && change_at <= restart_at) restart_at = -1;
  endtask

  // A time step that takes effect in cycle e
  function void after_step(longint e);
    longint t_new = fit.ns(e);
    longint t_restart;
    settle(e);
    restart_at = -1;
    fit.loose(e - 2, e + 4);
    fit.computing(e, Guard);
    if (pending_list != null)
      change_at = jmm_gate_model::change_time(t_new, pending_list.base, pending_list.cycle_time);
    if (oper == null) begin
      if (pending_list != null) begin
        void'(fit.begin_segment(e, admin_states));
        fit.change(pending_list, change_at, 1);
      end
      return;
    end
    t_restart = jmm_gate_model::change_time(t_new, oper.base, oper.cycle_time);
    void'(fit.begin_segment(e, admin_states));
    if (pending_list != null && change_at <= t_restart) begin
      fit.change(pending_list, change_at);
      restart_at = change_at;
    end else begin
      fit.change(oper, t_restart);
      restart_at = t_restart;
      if (pending_list != null) fit.change(pending_list, change_at);
    end
  endfunction

  // PROBES
  function jmm_fit_probe probe(int cls, int length, longint head, bit lone, string what);
    jmm_fit_probe p = new();
    p.frame = env.make_frame(cls, length, head);
    p.lone = lone;
    p.what = what;
    probes.push_back(p);
    env.send(p.frame);
    return p;
  endfunction

  function string probe_text(jmm_fit_probe p);
    return $sformatf("%s (%s, presented in cycle %0d at %0d ns)", p.frame.describe(), p.what,
                     p.frame.head_cycle, fit.ns(p.frame.head_cycle));
  endfunction

  // Every probe is judged in the cycle after its first beat is taken, with
  // the schedule known then.
  task observe();
    forever begin
      env.cycles(1);
      for (int i = next_unjudged; i < probes.size(); i++)
      if (!probes[i].judged && probes[i].frame.accept_cycle >= 0) judge(probes[i]);
      while (next_unjudged < probes.size() && probes[next_unjudged].judged) next_unjudged++;
    end
  endtask

  function void judge(jmm_fit_probe p);
    jmm_frame f = p.frame;
    int cls = f.cls;
    int length = f.data.size();
    longint taken = f.accept_cycle;
    longint c = taken - 2;
    p.judged = 1;
    p.eligible_cycle = c;

    // Taken only if open and fitting two cycles before
    if (fit.checked(c)) begin
      longint capped = fit.capped_close(cls, c);
      p.close = fit.next_close(cls, c);
      if (!fit.gates_at(c) [cls])
        env.fail($sformatf(
                 "%s: %s taken in cycle %0d, its class closed in cycle %0d (%0d ns)",
                 test_name,
                 probe_text(
                     p
                 ),
                 taken,
                 c,
                 fit.ns(
                     c
                 )
                 ));
      else if (capped >= 0 && fit.end_ns(length, c) > capped)
        env.fail($sformatf(
                 "%s: %s taken in cycle %0d; in cycle %0d it ends at E = %0d ns, after the close of class %0d at %0d ns",
                 test_name,
                 probe_text(
                     p
                 ),
                 taken,
                 c,
                 fit.end_ns(
                     length, c
                 ),
                 cls,
                 capped
                 ));
    end

    // A lone frame is taken two cycles after it first becomes eligible
    if (p.lone && fit.checked_between(f.head_cycle - 1, taken)) begin
      longint first = fit.first_eligible(cls, length, f.head_cycle, taken + 200_000);
      // The end of a computation is known to a few cycles only, so such a
      // frame is held to the close alone.
      if (fit.cap_ends_between(first, first)) computed_waits++;
      else if (first == f.head_cycle) taken_first++;
      else refused_first++;
      if (!fit.cap_ends_between(first, first) && first + 2 != taken)
        env.fail($sformatf(
                 "%s: %s taken in cycle %0d (%0d ns), first eligible in cycle %0d (%0d ns), so taken in cycle %0d expected",
                 test_name,
                 probe_text(
                     p
                 ),
                 taken,
                 fit.ns(
                     taken
                 ),
                 first,
                 first < 0 ? -1 : fit.ns(
                     first
                 ),
                 first < 0 ? -1 : first + 2
                 ));
    end

    // Instant (a): the first cycle of the last unbroken eligible run before the first beat
    if (fit.eligible(cls, length, taken - 1)) p.run_start = fit.run_start(cls, length, f.head_cycle, taken - 1);
    else if (fit.eligible(cls, length, c)) p.run_start = fit.run_start(cls, length, f.head_cycle, c);
  endfunction

  // Waits until the probe's frame is on the wire whole
  task wait_probe(jmm_fit_probe p, int limit = 60000);
    int waited = 0;
    while (!p.frame.finished && waited < limit) begin
      step_watch();
      waited++;
    end
    if (!p.frame.finished)
      env.fail($sformatf("%s: %s not sent after %0d cycles", test_name, probe_text(p), limit));
  endtask

  // One cycle, or one GATE_STATUS read held against the model
  task step_watch();
    bit [31:0] value;
    longint cycle;
    int hold;
    if (!watch_status) begin
      env.cycles(1);
      return;
    end
    env.reg_read(JMM_REG_GATE_STATUS, value);
    cycle = apb.access_cycle;
    status_reads++;
    if (!has_gate) begin
      if (value != 0) status_error($sformatf("GATE_STATUS %08h without the gate", value));
      return;
    end
    if (!fit.checked(cycle)) return;
    hold = fit.hold_at(cycle);
    if (value[15:8] != fit.gates_at(cycle))
      status_error($sformatf(
                   "GATE_STATUS %08h in cycle %0d (%0d ns): gates %02h expected",
                   value,
                   cycle,
                   fit.ns(
                       cycle
                   ),
                   fit.gates_at(
                       cycle
                   )
                   ));
    else if (hold >= 0 && value[3] != hold[0])
      status_error($sformatf(
                   "GATE_STATUS %08h in cycle %0d (%0d ns): hold %0d expected",
                   value,
                   cycle,
                   fit.ns(
                       cycle
                   ),
                   hold
                   ));
  endtask

  function void status_error(string text);
    status_wrong++;
    if (status_wrong <= 5) env.fail({test_name, ": ", text});
  endfunction

  // Express wait from instant (a), the start of the last unbroken eligible
  // run, or the cycle after the previous express /T/ word if later
  function void check_wait(jmm_fit_probe p, int add_frag_size);
    jmm_frame f = p.frame;
    longint from = p.run_start;
    longint wait_cycles;
    int bound = jmm_wait_checker::bound_cycles(add_frag_size);
    for (int i = 1; i < env.scoreboard.wire_order[1].size(); i++)
    if (env.scoreboard.wire_order[1][i] == f && env.scoreboard.wire_order[1][i-1].end_cycle + 1 > from)
      from = env.scoreboard.wire_order[1][i-1].end_cycle + 1;
    if (f.wire_start_cycle < 0 || p.run_start < 0) return;
    wait_cycles = f.wire_start_cycle - from;
    waits_checked++;
    if (wait_cycles > wait_worst) wait_worst = wait_cycles;
    if (wait_cycles > bound)
      env.fail($sformatf(
               "%s: %s waited %0d cycles from instant (a) in cycle %0d to its /S/ in cycle %0d, bound %0d (addFragSize %0d)",
               test_name,
               probe_text(
                   p
               ),
               wait_cycles,
               from,
               f.wire_start_cycle,
               bound,
               add_frag_size
               ));
  endfunction

  // Every probe taken and judged, and each one's /T/ before the close it was judged against
  task finish();
    int wire_checked = 0;
    env.drain(200000, {test_name, " traffic"});
    env.cycles(4);
    foreach (probes[i]) begin
      jmm_fit_probe p = probes[i];
      jmm_frame f = p.frame;
      if (!p.judged) begin
        env.fail($sformatf("%s: %s never taken", test_name, probe_text(p)));
        continue;
      end
      if (p.close < 0 || f.end_cycle < 0) continue;
      if (fit.segment_of(p.eligible_cycle) != fit.segment_of(f.end_cycle)) continue;
      wire_checked++;
      if (fit.ns(f.end_cycle) > p.close)
        env.fail($sformatf(
                 "%s: %s has its /T/ word at %0d ns, after the close of class %0d at %0d ns",
                 test_name,
                 probe_text(
                     p
                 ),
                 fit.ns(
                     f.end_cycle
                 ),
                 f.cls,
                 p.close
                 ));
    end
    $display(
        "GATE_FIT %s: %0d probes, lone ones %0d eligible when presented, %0d refused first and %0d waiting for a computation, %0d ends checked against closes, %0d express waits checked (worst %0d cycles), %0d GATE_STATUS reads (%0d wrong)",
        test_name, probes.size(), taken_first, refused_first, computed_waits, wire_checked, waits_checked,
        wait_worst, status_reads, status_wrong);
    if (has_gate && expect_refusals)
      check(refused_first > 0, {test_name, ": no probe was refused at first"});
    if (has_gate) check(taken_first > 0, {test_name, ": no probe was eligible when presented"});
    env.reg_write(JMM_REG_GATE_CTRL, 0);
  endtask

  // A lone probe of a class that the schedule opens again, presented after a
  // random pause, and waited for
  task random_probe(string what, bit [7:0] allowed = 8'hFF);
    bit [7:0] classes = (has_gate ? fit.classes_ahead(jmm_now(), 30_000) : 8'hFF) & allowed;
    int choices[$];
    jmm_fit_probe p;
    for (int k = 0; k < 8; k++) if (classes[k]) choices.push_back(k);
    if (choices.size() == 0) begin
      env.fail($sformatf("%s: no class opens after %0d ns", test_name, now_ns()));
      return;
    end
    choices.shuffle();
    p = probe(choices[0], $urandom_range(1514, 60), jmm_now() + $urandom_range(600, 20), 1, what);
    wait_probe(p);
  endtask

  // START LESS THAN M AFTER TIME ZERO
  // First the time not set since reset, a change
  // to {class 0 open 1000 ns, closed 1000 ns} at 2000 ns, and a frame of
  // 1500 octets presented 705 ns into the second window. Then first lists,
  // changes and restarts whose start times lie at random points under M, on
  // lists whose every entry start closes the classes open before it.
  task early_list();
    jmm_gate_list list;
    jmm_fit_probe p;
    longint open_time;
    watch_status = 1;
    anchor_time();
    env.configure(8'hFF, 0);
    list = make_list(0, 2000);
    list.add(8'h01, JMM_GCL_OP_SET, 1000);
    list.add(8'h00, JMM_GCL_OP_SET, 1000);
    write_list(list);
    enable(8'h00);
    request();
    $display("%s: request at %0d ns, change at %0d ns", test_name, request_ns, change_at);
    open_time = change_at + 2000;
    p = probe(0, 1500, cycle_at(open_time + 705), 1, "705 ns into a window of 1000 ns");
    wait_probe(p);
    repeat (10) random_probe("list from reset");

    hold_before_start();
    for (int round = 0; round < 6; round++) early_round(round);
  endtask

  // Hold before a list's start follows the Hold formula: with entry 0
  // SetGateStates of 64 ns and entry 1 Set-And-Hold-MAC, hold rises
  // HOLD_ADVANCE = 128 ns before entry 1, 64 ns before the start.
  task hold_before_start();
    jmm_gate_list list = make_list(0, 2000);
    longint rise_cycle = -1;
    longint last_low = -1;
    longint expected;
    list.add(8'h01, JMM_GCL_OP_SET, 64);
    list.add(8'h02, JMM_GCL_OP_HOLD, 936);
    list.add(8'h04, JMM_GCL_OP_RELEASE, 1000);
    disable_gate();
    env.reg_write(JMM_REG_GATE_HOLD_ADVANCE, 128);
    fit.hold_advance = 128;
    start_list(list, 1500 + $urandom_range(2500, 0), 8'h00);
    expected = cycle_at(change_at - 64) + 1;
    while (now_ns() < change_at + 100) begin
      bit [31:0] value;
      env.reg_read(JMM_REG_GATE_STATUS, value);
      if (fit.ns(apb.access_cycle) < change_at - 300) continue;
      if (value[3] && rise_cycle < 0) rise_cycle = apb.access_cycle;
      if (!value[3] && rise_cycle < 0) last_low = apb.access_cycle;
    end
    $display("%s: list from %0d ns with hold at entry 1, hold read low in cycle %0d (%0d ns) and set in cycle %0d (%0d ns), due in cycle %0d (%0d ns)",
             test_name, change_at, last_low, fit.ns(last_low), rise_cycle, fit.ns(rise_cycle),
             expected, fit.ns(expected));
    if (has_gate)
      check(rise_cycle >= expected && rise_cycle <= expected + 4 && last_low < expected, $sformatf(
            "%s: hold before the list at %0d ns read low in cycle %0d and set in cycle %0d, rises in cycle %0d (64 ns before the start)",
            test_name,
            change_at,
            last_low,
            rise_cycle,
            expected
            ));
    else check(rise_cycle < 0, {test_name, ": hold set without the gate"});
    wait_ns(change_at + 300);

    // Class 0 is open for 64 ns only, which no frame fits
    repeat (3) random_probe("list with hold at entry 1", 8'h06);
  endtask

  // A list started at base with the time just after zero and the gate enabled anew
  task start_list(jmm_gate_list list, longint base, bit [7:0] states);
    disable_gate();
    list.base = base;
    write_list(list);
    set_time($urandom_range(40, 0));
    enable(states);
    request();
  endtask

  task early_round(int round);
    jmm_gate_list first = random_list(0, 8'h0F, 8'h0F, 2 + round % 3);
    jmm_gate_list second;
    bit [7:0] states = ~first.gates[0] & 8'($urandom);
    longint restart_set;
    start_list(first, 1100 + round * 700 + $urandom_range(300, 0), states);
    $display("%s: round %0d, first list %s from %0d ns, requested at %0d ns", test_name, round,
             list_text(first), change_at, request_ns);
    check(change_at < Lookahead, $sformatf("%s: first list at %0d ns, not under M", test_name,
                                           change_at));
    wait_ns(change_at + 300);
    repeat (8) random_probe($sformatf("first list of round %0d", round));

    // A change under M after time zero, to a list whose entry 0 closes every class of the first
    if (round % 2 == 0) begin
      start_list(first, 1100 + $urandom_range(400, 0), states);
      wait_ns(change_at + 20);
      second = random_list(0, 8'hFF, 8'hF0, 2 + $urandom_range(2, 0));
      second.base = now_ns() + 300 + Guard;
      second.base += $urandom_range(Lookahead - 200 - second.base, 0);
      write_list(second);
      request();
      $display("%s: round %0d, change to %s at %0d ns, requested at %0d ns", test_name, round,
               list_text(second), change_at, request_ns);
      check(change_at < Lookahead, $sformatf("%s: change at %0d ns, not under M", test_name,
                                             change_at));
      repeat (10) random_probe($sformatf("change of round %0d", round));
    end

    // A restart under M after time zero, set just after zero
    settle(jmm_now());
    if (oper == null) begin
      env.fail($sformatf("%s: no list running for the restart of round %0d", test_name, round));
      return;
    end
    write_admin_states(~oper.gates[0] & 8'($urandom));
    restart_set = $urandom_range(1500, 0);
    for (int tries = 0; tries < 100; tries++) begin
      if (jmm_gate_model::change_time(restart_set, oper.base, oper.cycle_time) < Lookahead - 200)
        break;
      restart_set = $urandom_range(1500, 0);
    end
    set_time(restart_set);
    $display("%s: round %0d, time set to %0d ns, restart of %s at %0d ns", test_name, round,
             restart_set, list_text(oper), restart_at);
    check(restart_at < Lookahead, $sformatf("%s: restart at %0d ns, not under M", test_name,
                                            restart_at));
    env.cycles(200);
    repeat (10) random_probe($sformatf("restart of round %0d", round));
  endtask

  // A CHANGE LESS THAN M AHEAD OF A QUEUED CLOSE
  // The running list closes class 0 at S, which the lookahead walker has
  // queued when a change to t_ch = S - d is requested less than M before
  // S. A frame that fits S but not the new list's first close waits for the
  // next window, and one that runs past S but fits the new list's close is
  // taken at once.
  localparam longint OldOpen = 6000;
  localparam longint OldCycle = 8000;

  function jmm_gate_list old_list(longint base);
    jmm_gate_list list = make_list(base, OldCycle);
    list.add(8'h01, JMM_GCL_OP_SET, OldOpen);
    list.add(8'h00, JMM_GCL_OP_SET, OldCycle - OldOpen);
    return list;
  endfunction

  task change_near();
    longint distances[4] = '{300, 1200, 2500, 4000};
    watch_status = 0;
    set_time(64'd7 * Second);
    env.configure(8'hFF, 0);
    env.reg_write(JMM_REG_MAX_FRAME_LEN, 9000);
    env.cfg.max_frame_octets = 9000;
    env.rx_env.model_rx.max_frame_len = 9000;
    write_list(old_list(64'd7 * Second));
    enable(8'h00);
    request();
    wait_ns(change_at + 2 * Lookahead + 1000);
    foreach (distances[i]) begin
      for (int kind = 0; kind < 2; kind++) begin
        // past S the frame would need W above d - 131 ns, 2890 ns at most
        if (kind == 1 && distances[i] > 2700) continue;
        repeat (2) near_round(distances[i], kind);
      end
    end
    env.drain(200000, {test_name, " traffic"});
    env.reg_write(JMM_REG_MAX_FRAME_LEN, JMM_MAX_FRAME_LEN_RESET);
    env.cfg.max_frame_octets = JMM_MAX_FRAME_LEN_RESET;
    env.rx_env.model_rx.max_frame_len = JMM_MAX_FRAME_LEN_RESET;
  endtask

  // A random length whose wire time lies in (low, high] ns, -1 if none
  static function int length_between(longint low, longint high);
    int shortest = -1;
    int longest = -1;
    for (int length = 60; length <= 8996; length++) begin
      longint wire_time = jmm_gate_model::wire_ns(length);
      if (wire_time > low && wire_time <= high) begin
        if (shortest < 0) shortest = length;
        longest = length;
      end
    end
    return shortest < 0 ? -1 : $urandom_range(longest, shortest);
  endfunction

  task near_round(longint d, int kind);
    longint ahead = $urandom_range(Lookahead - d - 80, Guard + 80);  // t_ch less T_req
    longint close;
    longint t_change;
    longint open_length;
    longint offset;
    int length;
    jmm_gate_list list;
    jmm_fit_probe p;

    // the next old close far enough ahead for the writes
    close = oper.base + ((now_ns() - oper.base) / OldCycle + 1) * OldCycle + OldOpen;
    if (close - d - ahead < now_ns() + 1500) close += OldCycle;
    t_change = close - d;
    if (kind == 0) begin
      open_length = $urandom_range(d - 60, d / 3 > 50 ? d / 3 : 50);
      // the longest frame, 8996 octets, is 2890 ns on the wire
      offset = $urandom_range(open_length - 40, open_length > 2940 ? open_length - 2900 : 20);
      // too long for the rest of its window, short enough for a whole one and for S
      length = length_between(open_length - offset - 31 + 2, (d - offset - 31 - 2) < (open_length - 40) ?
                              d - offset - 31 - 2 : open_length - 40);
    end else begin
      open_length = d + 3000 + $urandom_range(1500, 0);
      offset = $urandom_range(300, 50);
      length = length_between(d - offset - 31 + 2, open_length - offset - 31 - 2);
    end
    if (length < 0) begin
      env.fail($sformatf("%s: no length for d %0d, window %0d, offset %0d", test_name, d,
                         open_length, offset));
      return;
    end
    list = make_list(t_change, OldCycle);
    list.add(8'h01, JMM_GCL_OP_SET, open_length);
    list.add(8'h00, JMM_GCL_OP_SET, OldCycle - open_length);
    write_list(list);
    while (now_ns() + 8 < t_change - ahead) env.cycles(1);
    request();
    $display("%s: old close at %0d ns, change at %0d ns requested at %0d ns, new close %0d ns after it, %0d octets at %0d ns after it",
             test_name, close, change_at, request_ns, open_length, length, offset);
    check(change_at == t_change && request_ns > close - Lookahead, $sformatf(
          "%s: change at %0d ns requested at %0d ns, meant for %0d ns with the old close at %0d ns queued",
          test_name,
          change_at,
          request_ns,
          t_change,
          close
          ));
    p = probe(0, length, cycle_at(t_change + offset), 1, $sformatf(
              "%0d ns after a change %0d ns ahead of a queued close", offset, d));
    wait_probe(p);

    // back to the old list, known more than M ahead
    write_list(old_list(now_ns() + Lookahead + 2000));
    request();
    wait_ns(change_at + 1000);
  endtask

  // A CLOSE AT THE START OF A RESTARTED LIST
  // {class 0 closed 10 us, open 10 us} restarts after an offset step.
  // GATE_ADMIN_STATES opens class 0 during the wait, so entry 0 closes it
  // at the restart time. Then a change requested during the wait, with its
  // time before the restart, closes class 0 at its own entry 0.
  localparam longint HalfCycle = 10_000;

  function jmm_gate_list restart_list(longint base);
    jmm_gate_list list = make_list(base, 2 * HalfCycle);
    list.add(8'h00, JMM_GCL_OP_SET, HalfCycle);
    list.add(8'h01, JMM_GCL_OP_SET, HalfCycle);
    return list;
  endfunction

  // Offset step whose restart time lands 'wait_ns' after the new time
  task step_to_restart(longint nominal, longint wait_ns);
    longint predicted;
    longint phase;
    longint wanted;
    longint adjust;
    settle(jmm_now());
    predicted = fit.ns(jmm_now() + 8) + nominal;
    phase = ((predicted - oper.base) % oper.cycle_time + oper.cycle_time) % oper.cycle_time;
    wanted = ((oper.cycle_time - wait_ns) % oper.cycle_time + oper.cycle_time) % oper.cycle_time;
    adjust = ((wanted - phase) % oper.cycle_time + oper.cycle_time) % oper.cycle_time;
    offset_step(nominal + adjust);
  endtask

  task restart_close();
    watch_status = 1;
    set_time(64'd7 * Second);
    env.configure(8'hFF, 0);
    env.reg_write(JMM_REG_MAX_FRAME_LEN, 9000);
    env.cfg.max_frame_octets = 9000;
    env.rx_env.model_rx.max_frame_len = 9000;
    write_list(restart_list(64'd7 * Second));
    enable(8'h00);
    request();
    wait_ns(change_at + 2 * Lookahead + 1000);
    for (int round = 0; round < 10; round++) restart_round(round);
    for (int round = 0; round < 6; round++) change_in_wait(round);
    // a base 50 ms back, so the backward steps keep it in the past
    write_list(admin_close_list(now_ns() - 50_000_000));
    request();
    wait_ns(change_at + 2000);
    for (int round = 0; round < 6; round++) backward_round(round);
    env.drain(200000, {test_name, " traffic"});
    env.reg_write(JMM_REG_MAX_FRAME_LEN, JMM_MAX_FRAME_LEN_RESET);
    env.cfg.max_frame_octets = JMM_MAX_FRAME_LEN_RESET;
    env.rx_env.model_rx.max_frame_len = JMM_MAX_FRAME_LEN_RESET;
  endtask

  task restart_round(int round);
    longint step_cycle;
    longint lead;
    int length = $urandom_range(8000, 2000);
    longint need = jmm_gate_model::wire_ns(length) + 31;
    bit fits = round % 3 == 2;
    jmm_fit_probe p;
    step_to_restart(64'd100_000 + 64'd80_000 * round + $urandom_range(10_000, 0),
                    $urandom_range(15_000, 4000));
    step_cycle = jmm_now();
    $display("%s: step to %0d ns, restart at %0d ns", test_name, fit.ns(step_cycle + 5), restart_at);

    // class 0 opened by GATE_ADMIN_STATES once the restart lies within M
    while (jmm_now() < step_cycle + 120 || now_ns() < restart_at - Lookahead) step_watch();
    write_admin_states(8'h01);
    lead = fits ? need + $urandom_range(400, 30) : $urandom_range(need - 30, 200);
    if (restart_at - lead < now_ns() + 60) lead = restart_at - now_ns() - 60;
    p = probe(0, length, cycle_at(restart_at - lead), 1, $sformatf(
              "%0d ns before the restart, %s", lead, lead >= need ? "fitting" : "not fitting"));
    wait_probe(p);
    write_admin_states(8'h00);
  endtask

  function jmm_gate_list admin_close_list(longint base);
    jmm_gate_list list = make_list(base, 2 * HalfCycle);
    list.add(8'h7F, JMM_GCL_OP_SET, HalfCycle);
    list.add(8'hFF, JMM_GCL_OP_SET, HalfCycle);
    return list;
  endfunction

  // A backward step of about 1 ms with GATE_ADMIN_STATES 0xFF, written before
  // the step, and entry 0 0x7F: the restart closes class 7.
  task backward_round(int round);
    int length = round < 2 ? 3000 : $urandom_range(6000, 1500);
    longint need = jmm_gate_model::wire_ns(length) + 31;
    bit fits = round % 3 == 2;
    longint lead;
    jmm_fit_probe p;
    write_admin_states(8'hFF);
    step_to_restart(-64'd1_000_000, $urandom_range(5000, 3000));
    $display("%s: backward step to %0d ns, restart at %0d ns", test_name, fit.ns(jmm_now() + 5),
             restart_at);
    env.cycles(120);
    lead = fits ? need + $urandom_range(300, 30) : $urandom_range(need - 30, 100);
    if (restart_at - lead < now_ns() + 60) lead = restart_at - now_ns() - 60;
    p = probe(7, length, cycle_at(restart_at - lead), 1, $sformatf(
              "%0d ns before the restart after a backward step, %s", lead, lead >= need ?
              "fitting" : "not fitting"));
    wait_probe(p);
  endtask

  task change_in_wait(int round);
    jmm_gate_list list = make_list(0, 5000);
    longint step_cycle;
    int length = $urandom_range(6000, 1000);
    longint need = jmm_gate_model::wire_ns(length) + 31;
    longint lead;
    longint restart;
    jmm_fit_probe p;
    // In odd rounds the restart lies within M of the step, so the lookahead
    // walker may have entered it before the change is requested.
    step_to_restart(64'd150_000 + 64'd70_000 * round, round % 2 ? $urandom_range(5000, 3500) :
                    $urandom_range(18_000, 9000));
    step_cycle = jmm_now();
    while (jmm_now() < step_cycle + 120) step_watch();
    write_admin_states(8'h01);
    list.add(8'h00, JMM_GCL_OP_SET, 2000);
    list.add(8'h01, JMM_GCL_OP_SET, 3000);
    list.base = now_ns() + 400 + Guard;
    list.base += $urandom_range(restart_at - list.base - 300, 100);
    write_list(list);
    restart = restart_at;
    request();
    $display("%s: step to %0d ns, restart at %0d ns, change requested at %0d ns for %0d ns",
             test_name, fit.ns(step_cycle + 5), restart, request_ns, change_at);
    check(change_at == list.base && change_at < restart, $sformatf(
          "%s: change at %0d ns, not before the restart at %0d ns", test_name, change_at, restart));
    lead = $urandom_range(need - 30, 100);
    if (change_at - lead < now_ns() + 60) lead = change_at - now_ns() - 60;
    p = probe(0, length, cycle_at(change_at - lead), 1, $sformatf(
              "%0d ns before a change requested during the restart wait", lead));
    wait_probe(p);
    write_admin_states(8'h00);
    write_list(restart_list(now_ns() + Lookahead + 3000));
    request();
    wait_ns(change_at + 2000);
  endtask

  // STEP WHILE FRAMES ARRIVE
  // Every gate open in the list and in GATE_ADMIN_STATES, so no close comes
  // before T_new + G while the restart time is computed and every frame is
  // eligible when it is presented. A preemptable frame is presented two
  // cycles before the TIME_OFFSET write starts and an express frame at a
  // swept cycle around it, or either alone.
  task step_compute();
    longint offsets[$] = '{100, 250, 500, 333, 180, -300, 37, -5, 1_000_000_000, -2000, 5000, 410,
                           120, 700, 460};
    int lags[$] = '{2, -6, -1, 0, 1, 3, 5, 8, 12, 20, 40, 60, 80, 95, 120};
    int shapes[5] = '{0, 0, 1, 2, 3};
    jmm_gate_list list = make_list(64'd7 * Second, 20_000);
    watch_status = 0;
    expect_refusals = 0;
    set_time(64'd7 * Second);
    env.configure(8'hF0, 1, 1);
    env.cfg.check_wait_bound = 1;
    list.add(8'hFF, JMM_GCL_OP_SET, 10_000);
    list.add(8'hFF, JMM_GCL_OP_SET, 10_000);
    write_list(list);
    enable(8'hFF);
    request();
    wait_ns(change_at + 2 * Lookahead + 1000);
    foreach (offsets[i]) step_round(offsets[i], lags[i], shapes[i%5]);
    step_round(400, 2, 0);
    env.cfg.check_wait_bound = 0;
    env.reg_write(JMM_REG_MAX_FRAME_LEN, 9000);
    env.cfg.max_frame_octets = 9000;
    env.rx_env.model_rx.max_frame_len = 9000;
    for (int round = 0; round < 8; round++) compute_round(round, list);
    env.drain(200000, {test_name, " traffic"});
    env.reg_write(JMM_REG_MAX_FRAME_LEN, JMM_MAX_FRAME_LEN_RESET);
    env.cfg.max_frame_octets = JMM_MAX_FRAME_LEN_RESET;
    env.rx_env.model_rx.max_frame_len = JMM_MAX_FRAME_LEN_RESET;
  endtask

  // A change requested with every gate open, to a list whose entry 0 closes
  // class 7. In even rounds t_ch = T_req + G, and a class 7 frame presented
  // while t_ch is computed runs past it. In odd rounds t_ch lies 20 us
  // further, and the frame runs past T_req + G only, which caps the next
  // close until t_ch is computed.
  task compute_round(int round, jmm_gate_list open_list);
    bit far = round % 2;
    jmm_gate_list list = make_list(0, 5000);
    int length = round < 2 ? 3000 : $urandom_range(3500, 2000);
    longint lead = $urandom_range(300, 40);
    longint ahead = far ? 20_000 : 0;
    jmm_fit_probe p;
    list.add(8'h7F, JMM_GCL_OP_SET, 2000);
    list.add(8'hFF, JMM_GCL_OP_SET, 3000);
    write_list(list);
    list.base = now_ns() + 60 + Guard + ahead;
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_NS, 32'(list.base % Second));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_SL, 32'(list.base / Second));
    env.reg_write(JMM_REG_GATE_ADMIN_BASE_SH, 32'((list.base / Second) >> 32));
    while (fit.ns(jmm_now() + 3) < list.base - ahead - Guard - 12) env.cycles(1);
    request();
    p = probe(7, length, cycle_at(request_ns + lead), 1, $sformatf(
              "%0d ns after a request for %0d ns", lead, change_at - request_ns));
    $display("%s: change requested at %0d ns for %0d ns, class 7 frame of %0d octets %0d ns after the request",
             test_name, request_ns, change_at, length, lead);
    check(change_at == list.base && change_at - request_ns <= Guard + ahead + 16, $sformatf(
          "%s: change at %0d ns requested at %0d ns, meant for T_req + %0d", test_name, change_at,
          request_ns, Guard + ahead));
    wait_probe(p);
    if (far && has_gate && fit.end_ns(length, p.frame.head_cycle) > request_ns + Guard)
      check(p.frame.accept_cycle > request_cycle + 90 && p.frame.accept_cycle <= request_cycle + 104,
            $sformatf(
            "%s: %s taken in cycle %0d, the change requested in cycle %0d is computed in the 92 cycles after it",
            test_name,
            probe_text(
                p
            ),
            p.frame.accept_cycle,
            request_cycle
            ));
    wait_ns(change_at + 2000);
    open_list.base = now_ns() + Lookahead + 2000;
    write_list(open_list);
    request();
    wait_ns(change_at + 500);
  endtask

  // Frames around one step. Shape 0: a preemptable frame two cycles before
  // the write and an express frame 'lag' cycles after it starts; 1 and 2: a
  // preemptable or an express frame alone at 'lag'; 3: as 0 with a time set.
  task step_round(longint offset, int lag, int shape);
    longint write_cycle = jmm_now() + 12;  // setup phase of the step write
    bit is_set = shape == 3;
    jmm_fit_probe pre;
    jmm_fit_probe exp;
    if (shape != 2)
      pre = probe(shape == 1 ? $urandom_range(3, 0) : 1, shape == 1 ? $urandom_range(1514, 200) : 353,
                  shape == 1 ? write_cycle + lag : write_cycle - 2, shape == 1 || lag >= -1,
                  shape == 1 ? $sformatf("%0d cycles after a time step", lag) :
                  "two cycles before a time step");
    if (shape != 1)
      exp = probe(shape == 2 ? $urandom_range(7, 4) : 4, shape == 2 ? $urandom_range(400, 60) : 366,
                  write_cycle + lag, shape == 2, $sformatf("%0d cycles after a time step", lag));
    while (jmm_now() < write_cycle - 1) env.cycles(1);
    if (is_set) set_time(now_ns() + 3000 + $urandom_range(1000, 0));
    else offset_step(offset);
    $display("%s: %s written in cycle %0d, time %0d ns after it, restart at %0d ns", test_name,
             is_set ? "time set" : $sformatf("offset %0d ns", offset), apb.complete_cycle,
             fit.ns(apb.complete_cycle + 6), restart_at);
    if (pre != null) wait_probe(pre);
    if (exp != null) wait_probe(exp);
    env.drain(20000, "frames around a time step");
    if (restart_at >= 0) wait_ns(restart_at + 500);
  endtask

  // FIT LOST BEHIND AN UNCUTTABLE MPACKET
  // addFragSize 3, no hold. An express frame that fits its window by a few
  // ns arrives just after an uncuttable preemptable mPacket was decided. It
  // stops fitting while that mPacket is on the wire and waits for its next
  // window, and its wait is measured from the start of its last eligible
  // run. Now and then the express frame fits with room to spare instead.
  localparam longint WindowNs = 2000;

  task fit_lost();
    jmm_gate_list list = make_list(64'd7 * Second, 2 * WindowNs);
    int lost = 0;
    watch_status = 0;
    expect_refusals = 0;
    set_time(64'd7 * Second);
    env.configure(8'h80, 1, 3);
    list.add(8'hFF, JMM_GCL_OP_SET, WindowNs);
    list.add(8'h7F, JMM_GCL_OP_SET, WindowNs);
    write_list(list);
    enable(8'h7F);
    request();
    wait_ns(change_at + 2 * Lookahead + 1000);
    for (int round = 0; round < 16; round++) begin
      bit keep = round % 4 == 3;
      jmm_fit_probe exp;
      jmm_fit_probe pre;
      longint open_time = oper.base + ((now_ns() - oper.base) / oper.cycle_time + 1) * oper.cycle_time;
      int length = $urandom_range(1514, 60);
      longint head;
      longint close_cycle;
      if (open_time < now_ns() + 1500) open_time += oper.cycle_time;
      close_cycle = cycle_at(open_time + WindowNs);
      if (!has_gate) head = jmm_now() + 400;
      else if (keep) head = cycle_at(open_time + 300);
      else begin
        // the last cycle in which it fits, less 0 to 2
        longint close = open_time + WindowNs;
        head = cycle_at(close - 31 - jmm_gate_model::wire_ns(length) + 1) - 1 - $urandom_range(2, 0);
      end
      pre = probe($urandom_range(6, 0), $urandom_range(315, 200), head - 4 - $urandom_range(3, 0), 1,
                  "uncuttable mPacket");
      exp = probe(7, length, head, 0, keep ? "fitting with room" : "fitting by a few ns");
      wait_probe(pre);
      wait_probe(exp);
      env.drain(20000, "frames of a fit round");
      check_wait(exp, 3);
      if (exp.frame.accept_cycle > close_cycle) lost++;
    end
    $display("%s: %0d express frames stopped fitting and waited for their next window",
             test_name, lost);
    if (has_gate) check(lost > 0, {test_name, ": no express frame stopped fitting"});
  endtask
endclass
