// RECOVERY PIPELINE MODEL CASES
// Each test places at the ports the sequence that a fault in the recovery
// pipeline model needed: two operations of one stream in neighbouring issue
// slots. Where the specification leaves the order of two operations free,
// the stream is read back and must show the state of one of the allowed
// orders, worked out on copies of the recovery model.
class jmm_frer_model_cases extends jmm_frer_recovery_tests;
  localparam int QUIET_CYCLES = 40;  // clear of the previous software operation
  localparam int JUDGED_WORDS = 26;  // CFG0 to CFG2, ST0 to ST6 and the 16 counters

  // delivery bookkeeping, independent of the recovery model
  bit seen[longint];  // vector streams, key handle and sequence number
  int last_operated[int];  // match streams
  bit uses_match[int];

  function new(jmm_frer_env env);
    super.new(env);
  endfunction

  static task run_case(jmm_frer_env env, string name);
    jmm_frer_model_cases cases = new(env);
    cases.run_named(name);
  endtask

  task run_named(string name);
    env.scoreboard.keep_matched = 1;
    prime_ports();
    case (name)
      "frer_fwd_same_stream_both_ports": same_stream_both_ports();
      "frer_fwd_config_then_frame": config_then_frame();
      "frer_fwd_tick_then_frame": tick_then_frame();
      "frer_issue_phase_sweep": issue_phase_sweep();
      "frer_order_late_descriptor_a": order_late_descriptor_a();
      "frer_apb_wait_under_traffic": apb_wait_under_traffic();
      "frer_dec_fifo_host_stall": dec_fifo_host_stall();
      default: env.fail($sformatf("no model case named %s", name));
    endcase
  endtask

  // BOOKKEEPING
  // A vector stream with a long history passes the first copy of every
  // number, a match stream every number that differs from the last one.
  function void forget(int handle);
    longint keys[$];
    foreach (seen[key]) if (key / 65536 == handle) keys.push_back(key);
    foreach (keys[i]) seen.delete(keys[i]);
    last_operated.delete(handle);
  endfunction

  function bit operate(int handle, int seq);
    longint key = longint'(handle) * 65536 + seq;
    bit pass;
    if (uses_match.exists(handle)) begin
      pass = !last_operated.exists(handle) || last_operated[handle] != seq;
      last_operated[handle] = seq;
    end else begin
      pass = !seen.exists(key);
      seen[key] = 1;
    end
    if (pass) expected_seqs[handle].push_back(seq);
    return pass;
  endfunction

  // FRAME PLACEMENT
  function jmm_frer_frame put_last(int port, jmm_frer_net_stream stream, int seq, longint last,
                                   int length, bit has_rtag = 1, string what = "");
    jmm_frer_frame f = stream == null ? no_stream_frame(length, what) :
        stream_frame(stream, seq, length, has_rtag, what);
    f.start_cycle = last - f.beats() + 1;
    env.rx_send(port, f);
    return f;
  endfunction

  // One frame of the stream on each port, B's last beat offset cycles after
  // A's. A parity of 0 or 1 puts A's last beat on an even or odd cycle.
  function void pair(jmm_frer_net_stream stream, int seq_a, int seq_b, int length_a, int length_b,
                     int offset, int parity = -1);
    jmm_frer_frame a = stream_frame(stream, seq_a, length_a, 1, "");
    jmm_frer_frame b = stream_frame(stream, seq_b, length_b, 1, "");
    longint earliest = cycle_now() + 4;
    longint last_a, last_b;
    int lead_a = a.beats() - 1;
    int lead_b = b.beats() - 1 - offset;
    if (cursor < earliest) cursor = earliest;
    last_a = cursor + (lead_a > lead_b ? lead_a : lead_b);
    if (parity >= 0 && last_a % 2 != parity) last_a++;
    last_b = last_a + offset;
    a.start_cycle = last_a - a.beats() + 1;
    b.start_cycle = last_b - b.beats() + 1;
    a.what = $sformatf("stream %0d seq %0d on A, B %0d cycles later", stream.handle, seq_a, offset);
    b.what = $sformatf("stream %0d seq %0d on B, %0d cycles after A", stream.handle, seq_b, offset);
    env.rx_send(PORT_A, a);
    env.rx_send(PORT_B, b);
    if (offset >= 0) begin
      void'(operate(stream.handle, seq_a));
      void'(operate(stream.handle, seq_b));
    end else begin
      void'(operate(stream.handle, seq_b));
      void'(operate(stream.handle, seq_a));
    end
    cursor = (last_a > last_b ? last_a : last_b) + 4;
  endfunction

  // STREAM STATE OF THE RECOVERY MODEL
  static function void copy_stream(jmm_frer_rcv_model to, jmm_frer_rcv_model from, int h);
    to.cfg0[h] = from.cfg0[h];
    to.cfg1[h] = from.cfg1[h];
    to.lreset_ms[h] = from.lreset_ms[h];
    to.record_version[h] = from.record_version[h];
    to.take_any[h] = from.take_any[h];
    to.recov_seq[h] = from.recov_seq[h];
    to.history[h] = from.history[h];
    to.fill[h] = from.fill[h];
    to.remaining[h] = from.remaining[h];
    for (int p = 0; p < 2; p++) begin
      to.individual_take_any[h][p] = from.individual_take_any[h][p];
      to.individual_seq[h][p] = from.individual_seq[h][p];
      to.individual_remaining[h][p] = from.individual_remaining[h][p];
    end
    to.latent_difference[h] = from.latent_difference[h];
    to.test_countdown[h] = from.test_countdown[h];
    to.reset_countdown[h] = from.reset_countdown[h];
    to.latent_flag[h] = from.latent_flag[h];
    for (int k = 0; k < STREAM_COUNTERS; k++) to.counters[h][k] = from.counters[h][k];
  endfunction

  function jmm_frer_rcv_model snapshot(int h);
    jmm_frer_rcv_model copy = new();
    env.model.catch_up();
    copy_stream(copy, env.model.rcv, h);
    return copy;
  endfunction

  function jmm_frer_rcv_model clone(jmm_frer_rcv_model from, int h);
    jmm_frer_rcv_model copy = new();
    copy_stream(copy, from, h);
    return copy;
  endfunction

  static function int judged_select(int i);
    return i < 3 ? i : i < 10 ? i + 1 : i + 6;
  endfunction

  // Words of the stream that differ from a model, as text
  function string differences(jmm_frer_rcv_model m, int h, bit [31:0] words[32]);
    string text = "";
    for (int i = 0; i < JUDGED_WORDS; i++) begin
      int sel = judged_select(i);
      bit [31:0] want = m.sw_read(h, sel);
      if (words[sel] !== want)
        text = {text, $sformatf(" word %0d reads %08h, expected %08h;", sel, words[sel], want)};
    end
    return text;
  endfunction

  // READ of every word, without comparing
  task read_stream(int h, output bit [31:0] words[32]);
    foreach (words[i]) words[i] = 0;
    for (int i = 0; i < JUDGED_WORDS; i++) begin
      env.ind_op(h, judged_select(i), IND_READ);
      env.read(REG_IND_DATA, words[judged_select(i)]);
    end
  endtask

  // The block must show one of the allowed orders, which the block model
  // then follows. An excluded order that matches is named in the report.
  task judge(string what, int h, jmm_frer_rcv_model orders[2], string names[2], bit allowed[2]);
    bit [31:0] words[32];
    int chosen = -1;
    string text = "";
    read_stream(h, words);
    for (int i = 0; i < 2; i++) begin
      string diff = differences(orders[i], h, words);
      if (allowed[i] && diff == "" && chosen < 0) chosen = i;
      else if (allowed[i]) text = {text, " ", names[i], ":", diff};
      else if (diff == "") text = {text, " the words match ", names[i], ", which is excluded;"};
    end
    env.model.ind_data = words[judged_select(JUDGED_WORDS - 1)];
    if (chosen < 0) begin
      env.fail({what, ": stream state of no allowed order;", text});
      return;
    end
    $display("ORDER %s: %s%s", what, names[chosen],
             allowed[0] && allowed[1] ? " (either allowed)" : "");
    copy_stream(env.model.rcv, orders[chosen], h);
  endtask

  // FRAME FORWARDING, SAME STREAM ON BOTH PORTS
  // A duplicate pair of a freshly reset stream, B's last beat from 3 cycles
  // before to 3 cycles after A's, so that the second copy issues in the slot
  // right behind the first. A second pair follows at once. Exactly one copy
  // of each number passes.
  task same_stream_both_ports();
    jmm_frer_net_stream individual, match;
    jmm_frer_net_stream streams[2];
    int lengths_a[4] = '{18, 64, 18, 64};
    int lengths_b[4] = '{18, 18, 64, 64};
    int seq = 10;
    add_stream(individual, 0, env.cfg0_value(1, .history(4), .individual(1)));
    add_stream(match, 1, env.cfg0_value(1, .match_algorithm(1)));
    uses_match[1] = 1;
    streams = '{individual, match};

    foreach (streams[s])
      for (int offset = -3; offset <= 3; offset++)
        for (int l = 0; l < 4; l++) begin
          int h = streams[s].handle;
          string what = $sformatf("stream %0d, B %0d cycles after A, lengths %0d and %0d", h,
                                  offset, lengths_a[l], lengths_b[l]);
          env.ind_op(h, SEL_COUNTER, IND_CLEAR);
          env.ind_op(h, SEL_CFG0, IND_RESET);
          forget(h);
          cursor = cycle_now() + 4;
          pair(streams[s], seq, seq, lengths_a[l], lengths_b[l], offset);
          pair(streams[s], seq + 1, seq + 1, lengths_a[l], lengths_b[l], offset);
          settle(what, '{h});
          expect_word(h, SEL_COUNTER + rcv_t::PASSED, ALL_BITS, 2, {what, ", PASSED"});
          expect_word(h, SEL_COUNTER + rcv_t::DISCARDED, ALL_BITS, 2, {what, ", DISCARDED"});
          expect_word(h, SEL_COUNTER + rcv_t::OUT_OF_ORDER, ALL_BITS, 0, {what, ", OUT_OF_ORDER"});
          expect_word(h, SEL_COUNTER + rcv_t::RESETS, ALL_BITS, 1, {what, ", RESETS"});
          if (h == 0)
            for (int p = 0; p < 2; p++) begin
              expect_word(h, SEL_COUNTER + rcv_t::A_PASSED + 4 * p, ALL_BITS, 2,
                          {what, $sformatf(", port %s PASSED", port_name(p))});
              expect_word(h, SEL_COUNTER + rcv_t::A_DISCARDED + 4 * p, ALL_BITS, 0,
                          {what, $sformatf(", port %s DISCARDED", port_name(p))});
            end
          seq += 2;
        end
  endtask

  // CONFIGURATION WRITE, THEN A FRAME OF ITS STREAM
  // A write of CFG0 with EN 0 to a recovering stream, with the frame's last
  // beat from 20 cycles before the IND_CMD access to 16 cycles after its
  // setup. The frame passes in both orders, and the stream's words tell
  // which order the block took.
  task config_then_frame();
    jmm_frer_net_stream stream;
    int h = 2;
    int seq = 1;
    bit [31:0] on = env.cfg0_value(1, .history(32));
    bit [31:0] off = env.cfg0_value(0, .history(32));
    add_stream(stream, h, on);
    send(PORT_A, stream, 0, 1);
    settle("first frame", '{h});
    env.model.ambiguity_is_error = 0;

    for (int offset = -20; offset <= 16; offset++) begin
      jmm_frer_frame f;
      jmm_frer_rcv_model start_state, orders[2];
      string names[2] = '{"frame before the write", "write before the frame"};
      bit allowed[2];
      longint setup;
      bit pass, strip, stale;
      string what = $sformatf("CFG0 EN 0, frame's last beat %0d cycles from the setup", offset);

      env.cycles(QUIET_CYCLES);
      env.ind_write(h, SEL_CFG0, on);
      env.cycles(QUIET_CYCLES);
      env.write(REG_IND_DATA, off);
      env.write(REG_IND_HANDLE, h);
      env.write(REG_IND_SELECT, SEL_CFG0);
      start_state = snapshot(h);
      setup = cycle_now() + 40;
      f = put_last(PORT_A, stream, seq, setup + offset, 24);
      f.what = what;
      while (cycle_now() + 1 < setup) env.cycles(1);
      env.write(REG_IND_CMD, IND_WRITE);
      check(env.apb.start_cycle == setup,
            $sformatf("%s: access set up at %0d, not %0d", what, env.apb.start_cycle, setup));
      env.drain(20_000, what);

      // Free between more than 16 cycles before the setup and the completing edge
      allowed[0] = f.last_cycle <= env.apb.complete_cycle;
      allowed[1] = f.last_cycle >= env.apb.start_cycle - OPERATION_NEAR_CYCLES;
      orders[0] = clone(start_state, h);
      orders[0].frame(PORT_A, 1, h, f.version, 1, seq, pass, strip, stale, f.length());
      check(pass && !stale, {what, ": model discards the frame before the write"});
      orders[0].sw_write(h, SEL_CFG0, off, env.model.sid_table[h].version);
      orders[1] = clone(start_state, h);
      orders[1].sw_write(h, SEL_CFG0, off, env.model.sid_table[h].version);
      orders[1].frame(PORT_A, 1, h, f.version, 1, seq, pass, strip, stale, f.length());
      check(pass && !stale, {what, ": model discards the frame after the write"});
      expected_seqs[h].push_back(seq);
      $display("CONFIG access %0d to %0d, frame's last beat %0d", env.apb.start_cycle,
               env.apb.complete_cycle, f.last_cycle);
      judge(what, h, orders, names, allowed);
      check_deliveries(what);
      seq++;
    end
    env.model.ambiguity_is_error = 1;
    env.ind_write(h, SEL_CFG0, on);
    send(PORT_A, stream, seq, 1);
    settle("after the sweep", '{h});
  endtask

  // TICK, THEN A FRAME OF ITS STREAM
  // Streams 0 to 23 have RESET_MS 1 and one passed frame, so the first
  // millisecond resets each of them. Their next frames end from 1 cycle
  // before to 95 cycles after the millisecond, 4 cycles apart plus a phase
  // of 0 to 3, so that frames take about every other issue slot and the
  // ticks, which go in handle order, the rest. Each frame then meets its own
  // tick at a different distance. Stream 24 ends well before the millisecond and
  // stream 25 after the tick window. A frame operated after its tick is the
  // first after a reset, one operated before it is not.
  localparam int TICK_STREAMS = 26;

  task tick_then_frame();
    jmm_frer_net_stream streams[TICK_STREAMS];
    jmm_frer_rcv_model start_state[TICK_STREAMS];
    jmm_frer_frame frames[TICK_STREAMS];
    int handles[$];
    longint low, high;
    longint last_on_port[2] = '{-1, -1};
    int placing[$];  // in the order of their last beats
    env.watchdog_limit = MILLISECOND_CYCLES + 150_000;
    for (int i = 0; i < TICK_STREAMS; i++) begin
      add_stream(streams[i], i, env.cfg0_value(1, .history(8), .reset_ms(1)));
      handles.push_back(i);
    end
    for (int i = 0; i < TICK_STREAMS; i++) send(i % 2, streams[i], 1, 1);
    settle("before the millisecond", handles);
    low = millisecond_low(1);
    high = millisecond_high(1);
    check(cycle_now() + 3000 < low, "tick_then_frame: setup ran into the millisecond");
    foreach (start_state[i]) start_state[i] = snapshot(i);

    placing.push_back(24);
    for (int i = 0; i < 24; i++) placing.push_back(i);
    placing.push_back(25);
    while (cycle_now() < low - 1000) env.cycles(100);
    env.model.ambiguity_is_error = 0;
    foreach (placing[n]) begin
      int i = placing[n];
      longint last;
      int port = i % 2;
      if (i < 24) last = high + 4 * i + (i % 4) - 1;
      else if (i == 24) last = low - OPERATION_NEAR_CYCLES - 24;
      else last = high + TICK_SPREAD_CYCLES + 24;
      check(last >= last_on_port[port] + 3, "tick_then_frame: frames of one port overlap");
      last_on_port[port] = last;
      frames[i] = put_last(port, streams[i], 2, last, 18);
      frames[i].what = $sformatf("stream %0d, last beat %0d cycles after the latest millisecond", i,
                                 last - high);
    end
    while (cycle_now() < high + TICK_SPREAD_CYCLES + 100) env.cycles(50);
    env.drain(20_000, "frames at the millisecond");

    for (int i = 0; i < TICK_STREAMS; i++) begin
      jmm_frer_rcv_model orders[2];
      string names[2] = '{"frame before the tick", "tick before the frame"};
      bit allowed[2];
      bit pass, strip, stale;
      longint last = frames[i].last_cycle;
      allowed[0] = last <= high + TICK_SPREAD_CYCLES;
      allowed[1] = last >= low - OPERATION_NEAR_CYCLES;
      orders[0] = clone(start_state[i], i);
      orders[0].frame(i % 2, 1, i, frames[i].version, 1, 2, pass, strip, stale, 18);
      check(pass && !stale, $sformatf("stream %0d: model discards the frame before the tick", i));
      orders[0].tick_stream(i);
      orders[1] = clone(start_state[i], i);
      orders[1].tick_stream(i);
      orders[1].frame(i % 2, 1, i, frames[i].version, 1, 2, pass, strip, stale, 18);
      check(pass && !stale, $sformatf("stream %0d: model discards the frame after the tick", i));
      expected_seqs[i].push_back(2);
      judge(frames[i].what, i, orders, names, allowed);
    end
    check_deliveries("frames at the millisecond");
    env.model.ambiguity_is_error = 1;
    $display("TICK millisecond between cycles %0d and %0d", low, high);
    settle("after the millisecond", handles);
  endtask

  // ISSUE PHASE SWEEP
  // Pairs of one stream with B's last beat 4 cycles before to 4 cycles after
  // A's, A's on even and odd cycles, as duplicates, in order and swapped.
  // Then a train with last beats in neighbouring cycles on both ports.
  localparam int TRAIN_SLOT = 6;  // 18 octets at line rate

  task issue_phase_sweep();
    jmm_frer_net_stream vector, match, individual;
    jmm_frer_net_stream streams[3];
    int lengths[3] = '{18, 64, 33};
    add_stream(vector, 3, env.cfg0_value(1, .history(32)));
    add_stream(match, 4, env.cfg0_value(1, .match_algorithm(1)));
    add_stream(individual, 5, env.cfg0_value(1, .history(32), .individual(1)));
    uses_match[4] = 1;
    streams = '{vector, match, individual};

    foreach (streams[s]) begin
      int seq = 100;
      for (int parity = 0; parity < 2; parity++)
        for (int offset = -4; offset <= 4; offset++)
          for (int kind = 0; kind < 3; kind++) begin
            int length_a = lengths[(kind + parity) % 3];
            int length_b = lengths[(kind + offset + 4) % 3];
            case (kind)
              0: pair(streams[s], seq, seq, length_a, length_b, offset, parity);
              1: pair(streams[s], seq, seq + 1, length_a, length_b, offset, parity);
              default: pair(streams[s], seq + 1, seq, length_a, length_b, offset, parity);
            endcase
            seq += 2;
          end
      settle($sformatf("stream %0d, pairs at every offset and phase", streams[s].handle),
             '{streams[s].handle});

      // Train: each number on both ports, B's last beat 1 to 3 cycles behind
      // A's. Frames of 18 octets keep the line-rate gap, because shorter
      // frames than 33 octets may be dropped without it.
      for (int shift = 1; shift <= 3; shift++) begin
        longint base = cursor + 8;
        for (int k = 0; k < 24; k++) begin
          longint last_a = base + TRAIN_SLOT * k;
          jmm_frer_frame a = put_last(PORT_A, streams[s], seq + k, last_a, 18);
          jmm_frer_frame b = put_last(PORT_B, streams[s], seq + k, last_a + shift, 18);
          a.what = $sformatf("train %0d, stream %0d seq %0d on A", shift, streams[s].handle,
                             seq + k);
          b.what = $sformatf("train %0d, stream %0d seq %0d on B", shift, streams[s].handle,
                             seq + k);
          void'(operate(streams[s].handle, seq + k));
          void'(operate(streams[s].handle, seq + k));
        end
        cursor = base + TRAIN_SLOT * 24 + shift + 4;
        seq += 24;
        settle($sformatf("stream %0d, train with B %0d behind", streams[s].handle, shift),
               '{streams[s].handle});
      end
    end
  endtask

  // LATE IDENTIFICATION ON PORT A
  // A 14-octet frame on A is identified only at its last beat. A long frame
  // on B, identified long before, ends 1 cycle before to 4 cycles after it.
  // Host transmit keeps the table busy meanwhile. Host receive must show
  // the frames in the order of their last beats, A first in a tie.
  task order_late_descriptor_a();
    jmm_frer_net_stream tns_stream, rtag_stream;
    int lengths_b[3] = '{1500, 300, 64};
    int seq = 0;
    add_stream(tns_stream, 6, env.cfg0_value(1, .history(32), .take_no_sequence(1)));
    add_stream(rtag_stream, 7, env.cfg0_value(1, .history(32)));

    for (int own_stream = 0; own_stream < 3; own_stream++)
      foreach (lengths_b[l])
        for (int offset = -1; offset <= 4; offset++) begin
          jmm_frer_frame a, b;
          jmm_frer_net_stream b_stream = own_stream == 2 ? rtag_stream : tns_stream;
          string label = $sformatf("A %0d, B length %0d, B %0d cycles after A", own_stream,
                                   lengths_b[l], offset);
          longint last_a;
          int first_host = env.scoreboard.matched_frames[OUT_HOST].size();
          int index_a = -1, index_b = -1;
          jmm_frer_frame host[$];
          b = stream_frame(b_stream, seq, lengths_b[l], 1, "");
          last_a = cycle_now() + 8 + b.beats() - offset;
          if (last_a < cycle_now() + 8) last_a = cycle_now() + 8;
          b.start_cycle = last_a + offset - b.beats() + 1;
          b.what = {"long B, ", label};
          a = put_last(PORT_A, own_stream == 0 ? null : tns_stream, 0, last_a, MIN_LENGTH, 0,
                       {"short A, ", label});
          a.what = {"short A, ", label};
          env.rx_send(PORT_B, b);
          if (own_stream != 0) expected_tagless[6] = expected_tagless.exists(6) ?
              expected_tagless[6] + 1 : 1;
          void'(operate(b_stream.handle, seq));
          for (int i = 0; i < 40; i++) begin
            jmm_frer_frame host_frame = jmm_frer_frame::random(16 + i % 9, env.model.tpid);
            host_frame.what = {"host transmit, ", label};
            host_frame.mask = 2'b11;
            host_frame.start_cycle = i == 0 ? last_a - 60 : -1;
            env.host_send(host_frame);
          end
          env.drain(20_000, label);
          host = env.scoreboard.matched_frames[OUT_HOST];
          for (int i = first_host; i < host.size(); i++) begin
            if (host[i].what == a.what) index_a = i;
            if (host[i].what == b.what) index_b = i;
          end
          if (index_a < 0 || index_b < 0)
            env.fail($sformatf("%s: host receive showed A at %0d and B at %0d", label, index_a,
                               index_b));
          else if ((offset >= 0) != (index_a < index_b))
            env.fail($sformatf("%s: host receive gave %s first", label,
                               index_a < index_b ? "A" : "B"));
          seq++;
        end
    settle("late identification on A", '{6, 7});
  endtask

  // IND_CMD UNDER TRAFFIC
  // Both ports carry copies of stream 10 at line rate, from 18 to 64 octets,
  // B up to 2 cycles behind A. Software works on streams 50 and 51, with
  // each IND_CMD set up 32 to 40 cycles after the previous one completed,
  // or as soon as the indirect registers are written. Every access is held
  // to the bound the APB rules give for its spacing.
  localparam int TRAFFIC_FRAMES = 700;

  task apb_wait_under_traffic();
    jmm_frer_net_stream traffic, quiet_vector, quiet_match;
    longint at;
    longint traffic_end;
    int ops = 0;
    int worst[2] = '{0, 0};  // spaced, unspaced
    int counted[2] = '{0, 0};
    bit [31:0] value;
    add_stream(traffic, 10, env.cfg0_value(1, .history(32)));
    add_stream(quiet_vector, 50, env.cfg0_value(1, .history(8)));
    add_stream(quiet_match, 51, env.cfg0_value(1, .match_algorithm(1)));

    at = cycle_now() + 100;
    for (int k = 0; k < TRAFFIC_FRAMES; k++) begin
      int length = 18 + (k * 7) % 47;
      jmm_frer_frame a = stream_frame(traffic, k, length, 1, "");
      jmm_frer_frame b = stream_frame(traffic, k, length, 1, "");
      a.start_cycle = at;
      b.start_cycle = at + k % 3;
      env.rx_send(PORT_A, a);
      env.rx_send(PORT_B, b);
      void'(operate(10, k));
      void'(operate(10, k));
      at += (length + 24 + 7) / 8;
    end
    traffic_end = at;

    while (cycle_now() < traffic_end) begin
      int h = ops % 2 ? 51 : 50;
      int kind = ops % 5;
      int spacing = ops % 3 == 2 ? 0 : IND_CMD_SPACING + ops % 9;
      int op = kind == 0 ? IND_WRITE : kind == 2 ? IND_CLEAR : kind == 3 ? IND_RESET : IND_READ;
      int select = kind == 0 || kind == 1 ? SEL_CFG1 : kind == 4 ? SEL_ST0 : SEL_COUNTER;
      int spaced;
      if (op == IND_WRITE) env.write(REG_IND_DATA, $urandom);
      env.write(REG_IND_HANDLE, h);
      env.write(REG_IND_SELECT, select);
      while (cycle_now() + 1 - env.apb.ind_cmd_done < spacing) env.cycles(1);
      env.write(REG_IND_CMD, op);
      spaced = env.apb.ind_gap >= IND_CMD_SPACING;
      if (env.apb.wait_states > (spaced ? APB_SPACED_WAIT_BOUND : APB_WAIT_BOUND))
        env.fail($sformatf("IND_CMD operation %0d set up at %0d, %0d cycles after the previous one completed, took %0d wait states",
                           op, env.apb.start_cycle, env.apb.ind_gap, env.apb.wait_states));
      if (env.apb.wait_states > worst[!spaced]) worst[!spaced] = env.apb.wait_states;
      counted[!spaced]++;
      if (op == IND_READ) env.check_read(REG_IND_DATA, $sformatf("READ of stream %0d word %0d under traffic", h, select));
      ops++;
    end
    check(counted[0] >= 20 && counted[1] >= 10,
          $sformatf("apb_wait_under_traffic: only %0d spaced and %0d unspaced IND_CMD writes",
                    counted[0], counted[1]));
    $display("APB under traffic: %0d IND_CMD writes spaced 32 or more, at most %0d wait states; %0d closer, at most %0d",
             counted[0], worst[0], counted[1], worst[1]);
    settle("traffic with software", '{10, 50, 51});
  endtask

  // HOST STALL UNTIL THE BUFFERS HOLD 126 FRAMES EACH
  // Both ports send 140 frames of 64 octets at line rate while host receive
  // is stalled, so each buffer commits 126 and drops the rest as overflows.
  // The decision queue then holds 252 decisions. The streams' counters are
  // read before the stall ends, so every committed frame must have been
  // operated. In the second round B carries duplicates of A's frames, which
  // are discarded, between frames of its own stream.
  localparam int STALL_FRAMES = 140;
  localparam int STALL_SLOT = 11;  // 64 octets at line rate

  task dec_fifo_host_stall();
    jmm_frer_net_stream vector, match;
    add_stream(vector, 20, env.cfg0_value(1, .history(32)));
    add_stream(match, 21, env.cfg0_value(1, .match_algorithm(1)));
    uses_match[21] = 1;
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_EXACT;
    for (int round = 0; round < 2; round++) stall_round(round, vector, match);
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
  endtask

  task stall_round(int round, jmm_frer_net_stream vector, jmm_frer_net_stream match);
    longint start;
    int host_before;
    int base_a = round == 0 ? 0 : RX_BUFFER_FRAMES;
    int passed_a = 0, passed_b = 0, duplicates = 0;
    int extra_b;
    bit [31:0] overflow_a, overflow_b;
    bit [31:0] before_a, before_b;
    int model_before_b;
    string what = $sformatf("round %0d with the host stalled", round);

    env.read(REG_COUNTER_BASE + 4 * CNT_RXA_OVERFLOW, before_a);
    env.read(REG_COUNTER_BASE + 4 * rx_counter(PORT_B, CNT_RXA_OVERFLOW), before_b);
    env.ind_op(20, SEL_COUNTER, IND_CLEAR);
    env.ind_op(21, SEL_COUNTER, IND_CLEAR);
    env.model.catch_up();
    model_before_b = env.model.counters[rx_counter(PORT_B, CNT_RXA_OVERFLOW)];
    env.hrx.stalled = 1;
    env.cycles(8);
    host_before = env.hrx.frames;
    start = cycle_now() + 20;

    for (int k = 0; k < STALL_FRAMES; k++) begin
      longint first = start + k * STALL_SLOT;
      bit duplicate = round == 1 && k % 2 == 0;
      jmm_frer_frame a = stream_frame(vector, base_a + k, 64, 1, "");
      jmm_frer_frame b = duplicate ? stream_frame(vector, base_a + k, 64, 1, "") :
          stream_frame(match, 1000 * round + k, 64, 1, "");
      a.start_cycle = first;
      b.start_cycle = first + (duplicate ? k % 4 : 3);
      a.what = $sformatf("%s, A frame %0d", what, k);
      b.what = $sformatf("%s, B frame %0d", what, k);
      env.rx_send(PORT_A, a);
      env.rx_send(PORT_B, b);
      if (k < RX_BUFFER_FRAMES) begin
        if (operate(20, base_a + k)) passed_a++;
        if (duplicate) begin
          if (!operate(20, base_a + k)) duplicates++;
        end else if (operate(21, 1000 * round + k)) passed_b++;
      end
    end

    env.drain_stimulus(STALL_FRAMES * STALL_SLOT + 1000);
    env.cycles(200);
    check(env.hrx.frames == host_before, {what, ": host receive delivered while stalled"});
    env.read(REG_COUNTER_BASE + 4 * CNT_RXA_OVERFLOW, overflow_a);
    env.read(REG_COUNTER_BASE + 4 * rx_counter(PORT_B, CNT_RXA_OVERFLOW), overflow_b);
    overflow_a -= before_a;
    overflow_b -= before_b;

    // A's first frame is stalled at the head of host receive. In the second
    // round B's first duplicate has no passed frame of B ahead of it and is
    // skipped while A's frame is still leaving. The later ones wait until
    // buffer B has read B's passed frames ahead of them. B commits one
    // frame more for each skip, as the model counts them, and those frames'
    // numbers were dropped on A and pass.
    env.model.catch_up();
    extra_b = STALL_FRAMES - RX_BUFFER_FRAMES -
        (env.model.counters[rx_counter(PORT_B, CNT_RXA_OVERFLOW)] - model_before_b);
    if (overflow_a != STALL_FRAMES - RX_BUFFER_FRAMES ||
        overflow_b != STALL_FRAMES - RX_BUFFER_FRAMES - extra_b)
      env.fail($sformatf("%s: overflows A %0d and B %0d, expected %0d and %0d", what, overflow_a,
                         overflow_b, STALL_FRAMES - RX_BUFFER_FRAMES,
                         STALL_FRAMES - RX_BUFFER_FRAMES - extra_b));
    for (int k = RX_BUFFER_FRAMES; k < RX_BUFFER_FRAMES + extra_b; k++)
      if (round == 1 && k % 2 == 0) begin
        if (operate(20, base_a + k)) passed_a++;
      end else if (operate(21, 1000 * round + k)) passed_b++;
    expect_word(20, SEL_COUNTER + rcv_t::PASSED, ALL_BITS, passed_a, {what, ", stream 20 PASSED"});
    expect_word(20, SEL_COUNTER + rcv_t::DISCARDED, ALL_BITS, duplicates,
                {what, ", stream 20 DISCARDED"});
    expect_word(21, SEL_COUNTER + rcv_t::PASSED, ALL_BITS, passed_b, {what, ", stream 21 PASSED"});
    env.check_counters(what);
    $display("STALL %s: %0d and %0d frames passed, %0d duplicates discarded, overflows %0d and %0d",
             what, passed_a, passed_b, duplicates, overflow_a, overflow_b);
    env.hrx.stalled = 0;
    settle({what, ", after the stall"}, '{20, 21});
  endtask
endclass
