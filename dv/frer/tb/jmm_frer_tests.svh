// TESTS
// The final drain and counter checks run after every test.
class jmm_frer_tests;
  jmm_frer_env env;

  localparam bit [47:0] HOST_ADDRESS = 48'h02_4A_4D_00_00_01;
  localparam bit [47:0] PEER_ADDRESS = 48'h02_4A_4D_00_00_02;

  function new(jmm_frer_env env);
    this.env = env;
  endfunction

  static function bit [47:0] station(int n);
    return 48'h02_4A_4D_46_00_00 + n;
  endfunction

  function void check(bit condition, string text);
    if (!condition) env.fail(text);
  endfunction

  // Frame to a station, with an optional VLAN tag and R-TAG
  function jmm_frer_frame frame_to(int length, bit [47:0] da, int vid = -1, int rtag = -1,
                                   string what = "", bit [47:0] sa = HOST_ADDRESS);
    jmm_frer_frame f = jmm_frer_frame::build(length, da, sa, vid, rtag, env.model.tpid);
    f.what = what;
    return f;
  endfunction

  function jmm_frer_frame any_frame(int length, string what = "");
    jmm_frer_frame f = jmm_frer_frame::random(length, env.model.tpid);
    f.what = what;
    return f;
  endfunction

  // Keeps the driver queue short in long tests.
  task feed_host(jmm_frer_frame f);
    while (env.host.pending.size() >= 16) env.cycles(1);
    env.host_send(f);
  endtask

  task feed_rx(int port, jmm_frer_frame f);
    while (env.rx[port].pending.size() >= 16) env.cycles(1);
    env.rx_send(port, f);
  endtask

  static function int extra_beat(int length);
    return (length % 8 == 1 || length % 8 == 2) ? 0 : 1;
  endfunction

  // Host transmit stalls against one cycle per tagged frame whose length
  // modulo 8 is not 1 or 2, summed from the first frame, so a stall that
  // falls while the next frame is presented is still covered. Each excess is
  // reported once and then taken as the new start.
  function void check_host_stalls(jmm_frer_frame sent[$], bit is_tagged[$], string what);
    int stalls = 0;
    int allowed = 0;
    int over = 0;
    int beats = 0;
    foreach (sent[i]) begin
      stalls += sent[i].stall_cycles;
      if (is_tagged[i]) allowed += extra_beat(sent[i].length());
      beats += sent[i].beats();
      if ($test$plusargs("STALLS") && sent[i].stall_cycles > 0)
        $display("STALL %s first %0d last %0d stall %0d, %0d up to it, %0d allowed", sent[i].describe(),
                 sent[i].first_cycle, sent[i].last_cycle, sent[i].stall_cycles, stalls, allowed);
      if (stalls > allowed) begin
        if (over < 5)
          env.fail($sformatf(
                   "%s: %s stalled host transmit %0d cycles, %0d stall cycles up to it against %0d allowed",
                   what, sent[i].describe(), sent[i].stall_cycles, stalls, allowed));
        over += stalls - allowed;
        allowed = stalls;
      end
    end
    $display("THROUGHPUT %s: %0d frames, %0d beats in %0d cycles, %0d stall cycles, %0d over the allowance",
             what, sent.size(), beats, sent[$].last_cycle - sent[0].first_cycle + 1, stalls, over);
  endfunction

  // SMOKE
  // One generating stream that host receive also identifies, with EN 0 and
  // STRIP 1, and frames that match nothing. The port outputs are looped back
  // into the receive ports.
  task smoke();
    int lengths[] = '{14, 15, 60, 64, 65, 127, 128, 129, 1000, 1514, 1994, 17};
    env.sid_write(2, station(2), 1, 1);
    env.stream_config(2, env.cfg0_value(0, .strip(1)));
    env.tx[0].loop_to = env.rx[0];
    env.tx[1].loop_to = env.rx[1];
    foreach (lengths[i]) begin
      jmm_frer_frame plain = any_frame(lengths[lengths.size()-1-i], "unmatched");
      env.host_send(frame_to(lengths[i], station(2), -1, -1, "stream 2"));
      plain.mask = i % 3 + 1;
      env.host_send(plain);
    end
    env.drain(100_000, "smoke traffic");
    env.tx[0].loop_to = null;
    env.tx[1].loop_to = null;
    env.gen_check(2);
    env.sid_check(2);
    check(env.scoreboard.matched[OUT_HOST] == 40, $sformatf(
          "smoke: %0d frames on host receive, 40 expected", env.scoreboard.matched[OUT_HOST]));
  endtask

  // HOST TRANSMIT AT EVERY LENGTH
  // Every length into both ports at one beat a cycle, ports always ready.
  // Only a tagged frame whose length modulo 8 is not 1 or 2 may hold the host
  // for one cycle. That cycle may fall after the frame's last beat, while the
  // next frame is presented, so stalls are held against the allowance of the
  // frames before them: over every run of frames from the first, the stall
  // cycles may not exceed the cycles allowed.
  task htx_every_length(bit generating, bit vlan);
    jmm_frer_frame sent[$];
    int first = MIN_LENGTH;
    int over = 0;
    int stalls = 0;
    int allowed_total = 0;
    int beats = 0;
    longint span;
    env.watchdog_limit = 1_500_000;
    if (generating) env.sid_write(1, station(1), 1, 0, 0, !vlan, 2'b11, vlan ? 100 : 0);
    for (int length = first; length <= MAX_LENGTH; length++) begin
      jmm_frer_frame f;
      if (generating) f = frame_to(length, station(1), vlan ? 100 : -1, -1, "stream 1");
      else if (vlan) f = frame_to(length, station(9), 100, -1, "VLAN, no stream");
      else f = any_frame(length, "no stream");
      feed_host(f);
      sent.push_back(f);
    end
    env.drain(600_000, "every host length");
    foreach (sent[i]) begin
      int length = sent[i].length();
      // a frame under 16 octets is never VLAN tagged, so it misses a VLAN entry
      bit is_tagged = generating && length + RTAG_OCTETS <= MAX_LENGTH && (!vlan || length >= 16);
      if ($test$plusargs("STALLS") && i < 40)
        $display("STALL %s first %0d last %0d stall %0d", sent[i].describe(), sent[i].first_cycle,
                 sent[i].last_cycle, sent[i].stall_cycles);
      stalls += sent[i].stall_cycles;
      allowed_total += is_tagged ? extra_beat(length) : 0;
      beats += sent[i].beats();
      if (stalls > allowed_total) begin
        if (over < 10)
          env.fail($sformatf(
                   "host transmit: %s stalled %0d cycles, %0d stall cycles up to it against %0d allowed",
                   sent[i].describe(), sent[i].stall_cycles, stalls, allowed_total));
        over++;
        allowed_total = stalls;
      end
    end
    stalls = 0;
    foreach (sent[i]) stalls += sent[i].stall_cycles;
    span = sent[$].last_cycle - sent[0].first_cycle + 1;
    $display("THROUGHPUT host transmit %s%s: %0d frames, %0d beats in %0d cycles, %0d stall cycles, %0d frames over the allowance",
             generating ? "tagged" : "untagged", vlan ? " VLAN" : "", sent.size(), beats, span,
             stalls, over);
    if (generating) env.gen_check(1);
  endtask

  // SEQUENCE WRAP
  // GenSeqNum goes once round and on, every number checked on the port.
  task htx_seq_wrap();
    int total = 65536 + 40;
    env.watchdog_limit = 1_200_000;
    env.sid_write(0, station(0), 1, 0, 0, 1, 2'b01);
    for (int i = 0; i < total; i++) begin
      feed_host(frame_to(i % 7 == 0 ? 70 : MIN_LENGTH, station(0), -1, -1, "stream 0"));
      if (i == 65530) begin
        env.drain(20_000, "frames before the wrap");
        env.gen_check(0);
      end
    end
    env.drain(50_000, "frames after the wrap");
    env.gen_check(0);
    check(env.model.gen_seq[0] == 40, "sequence wrap: generator model did not wrap");
  endtask

  // ALREADY TAGGED HOST FRAMES
  // A frame that carries an R-TAG at its insertion point goes unchanged and
  // leaves the generator alone. Frames with 0xF1C1 elsewhere, or too short to
  // hold the tag, are tagged.
  task htx_already_tagged();
    env.sid_write(1, station(1), 1, 0, 0, 1, 2'b11);
    env.sid_write(2, station(2), 1, 0, 0, 0, 2'b11, 7);
    for (int i = 0; i < 6; i++) begin
      env.host_send(frame_to(64 + i, station(1), -1, 1000 + i, "carries an R-TAG at 12"));
      env.host_send(frame_to(80 + i, station(1), -1, -1, "plain"));
      env.host_send(frame_to(90 + i, station(2), 7, 2000 + i, "carries an R-TAG at 16"));
      env.host_send(frame_to(70 + i, station(2), 7, -1, "VLAN plain"));
    end
    begin
      jmm_frer_frame f;
      // 0xF1C1 at octet 12 of a 17-octet frame is no R-TAG
      f = frame_to(17, station(1), -1, 5, "0xF1C1 at 12, too short");
      env.host_send(f);
      f = frame_to(18, station(1), -1, 6, "R-TAG of exactly 18 octets");
      env.host_send(f);
      f = frame_to(21, station(2), 7, 7, "0xF1C1 at 16, too short");
      env.host_send(f);
      f = frame_to(100, station(1), -1, -1, "0xF1C1 at 16 of an untagged frame");
      f.put16(16, RTAG_ETHERTYPE);
      env.host_send(f);
      f = frame_to(100, station(9), -1, 9, "R-TAG, no stream");
      env.host_send(f);
    end
    env.drain(20_000, "already tagged frames");
    env.gen_check(1);
    env.gen_check(2);
  endtask

  // SEQUENCE GENERATION RESET
  task htx_gen_reset();
    jmm_frer_frame long_frame;
    env.sid_write(4, station(4), 1, 0, 0, 1, 2'b11);
    env.sid_write(5, station(5), 1, 0, 0, 1, 2'b10);
    for (int i = 0; i < 20; i++) begin
      env.host_send(frame_to($urandom_range(300, 14), station(4), -1, -1, "stream 4"));
      if (i % 4 == 0) env.host_send(frame_to(64, station(5), -1, -1, "stream 5"));
    end
    env.drain(20_000, "frames before the reset");
    env.gen_check(4);
    env.gen_reset(4);
    env.gen_check(4);
    env.gen_check(5);
    for (int i = 0; i < 5; i++) env.host_send(frame_to(100, station(4), -1, -1, "after the reset"));
    env.drain(5_000, "frames after the reset");
    env.gen_check(4);

    // A frame that took its number before the write keeps it, the next one takes 0.
    long_frame = frame_to(MAX_LENGTH - RTAG_OCTETS, station(4), -1, -1, "number taken before");
    env.host_send(long_frame);
    env.host_send(frame_to(64, station(4), -1, -1, "first after the write"));
    while (long_frame.id_cycle < 0) env.cycles(1);
    env.cycles(60);
    env.gen_reset(4);
    env.drain(5_000, "reset in mid-frame");
    env.gen_check(4);
    env.gen_reset(63);
    env.gen_check(63);
  endtask

  // MAXIMUM LENGTH
  // Host frames on a generating stream up to the limit, looped back from the
  // port outputs into the receive ports. A frame is sent only if its tagged
  // length is within the maximum.
  task htx_max_length();
    int lengths[] = '{MAX_LENGTH - 6, MAX_LENGTH - 5, MAX_LENGTH, MAX_LENGTH - 7, MAX_LENGTH - 4};
    env.sid_write(1, station(1), 1, 0, 0, 1, 2'b11);
    env.sid_write(2, station(2), 1, 0, 0, 0, 2'b11, 12);
    env.tx[0].loop_to = env.rx[0];
    env.tx[1].loop_to = env.rx[1];
    foreach (lengths[i]) begin
      env.host_send(frame_to(lengths[i], station(1), -1, -1, "stream 1"));
      env.host_send(frame_to(lengths[i], station(2), 12, -1, "stream 2, VLAN"));
      env.host_send(frame_to(64, station(1), -1, -1, "short after"));
    end
    env.host_send(any_frame(MAX_LENGTH, "maximum, no stream"));
    env.host_send(frame_to(MAX_LENGTH, station(1), -1, 77, "maximum with an R-TAG"));
    begin
      jmm_frer_frame over = any_frame(MAX_LENGTH + 1, "one over, no stream");
      env.host_send(over);
      over = any_frame(2047, "tuser maximum");
      env.host_send(over);
    end
    env.drain(60_000, "maximum-length frames");
    env.tx[0].loop_to = null;
    env.tx[1].loop_to = null;

    // The receive ports take the maximum and drop one octet more.
    env.rx_send(PORT_A, any_frame(MAX_LENGTH, "receive maximum"));
    env.rx_send(PORT_A, any_frame(MAX_LENGTH + 1, "receive one over"));
    env.rx_send(PORT_B, frame_to(MAX_LENGTH + 6, station(1), -1, 3, "tagged over"));
    env.rx_send(PORT_B, frame_to(MAX_LENGTH, station(1), -1, 4, "tagged maximum"));
    env.drain(10_000, "receive maximum");
    env.gen_check(1);
    env.gen_check(2);
  endtask

  // LENGTH MISMATCH
  // tlast before the tuser length is reached, and after it, on a generating
  // stream and on frames that match nothing.
  task htx_length_mismatch();
    env.sid_write(3, station(3), 1, 0, 0, 1, 2'b11);
    for (int i = 0; i < 8; i++) begin
      jmm_frer_frame f;
      int announced = 40 + 37 * i;
      f = frame_to(announced - 8 * (1 + i % 3), station(3), -1, -1, "tlast early, stream 3");
      f.tuser_length = announced;
      env.host_send(f);
      f = frame_to(announced + 8 * (1 + i % 4), station(3), -1, -1, "tlast late, stream 3");
      f.tuser_length = announced;
      env.host_send(f);
      f = any_frame(announced - 8 * (1 + i % 2), "tlast early");
      f.tuser_length = announced;
      env.host_send(f);
      f = any_frame(announced + 16, "tlast late");
      f.tuser_length = announced;
      env.host_send(f);
      env.host_send(frame_to(announced, station(3), -1, -1, "matching length"));
    end
    env.drain(20_000, "length mismatches of whole beats");

    // The same beat count with one octet more or less
    for (int i = 0; i < 6; i++) begin
      jmm_frer_frame f;
      f = frame_to(99 + i, station(3), -1, -1, "one octet short");
      f.tuser_length = 100 + i;
      env.host_send(f);
      f = any_frame(101 + i, "one octet long");
      f.tuser_length = 100 + i;
      env.host_send(f);
      env.host_send(any_frame(100 + i, "matching length"));
    end
    env.drain(20_000, "length mismatches inside a beat");
    env.gen_check(3);
  endtask

  // PORT DOWN
  // A frame whose mask is empty once the down ports are removed is dropped
  // untagged, so its stream's generator does not advance. Stream 7 has an
  // empty transmit mask and never advances.
  task htx_port_down();
    bit [1:0] states[] = '{2'b01, 2'b10, 2'b00, 2'b11};
    env.sid_write(6, station(6), 1, 0, 0, 1, 2'b11);
    env.sid_write(7, station(7), 1, 0, 0, 1, 2'b00);
    env.sid_write(8, station(8), 1, 0, 0, 1, 2'b10);
    foreach (states[s]) begin
      env.set_port_up(states[s]);
      env.cycles(4);
      env.check_read(REG_STATUS, "link state");
      for (int i = 0; i < 6; i++) begin
        jmm_frer_frame f = any_frame($urandom_range(200, 14), "no stream");
        f.mask = i % 4;
        env.host_send(f);
        env.host_send(frame_to($urandom_range(200, 14), station(6), -1, -1, "stream 6"));
        env.host_send(frame_to(64, station(7), -1, -1, "stream 7, empty mask"));
        env.host_send(frame_to(64, station(8), -1, -1, "stream 8, port B"));
      end
      env.drain(20_000, $sformatf("frames with port_up %02b", states[s]));
      env.check_counters($sformatf("port_up %02b", states[s]));
      for (int h = 6; h <= 8; h++) env.gen_check(h);
    end
    check(env.model.gen_seq[7] == 0, "htx_port_down: the model advanced the generator of stream 7");
  endtask

  // ADMISSION UNDER A STALLED PORT
  // Port A does not take anything. Frames for both ports are admitted while
  // A's FIFO has room for the whole frame and a frame slot, frames for B alone
  // flow past, and the next frame for both waits whole.
  task htx_admission_stall();
    jmm_frer_frame held;
    jmm_frer_frame early[$];
    int b_before;
    env.sid_write(1, station(1), 1, 0, 0, 1, 2'b11);

    // Words: eight tagged frames of 1,000 octets fill 256 words.
    env.tx[0].stalled = 1;
    for (int i = 0; i < 8; i++) begin
      jmm_frer_frame f = frame_to(994, station(1), -1, -1, "fills A");
      env.host_send(f);
      early.push_back(f);
    end
    for (int i = 0; i < 5; i++) begin
      jmm_frer_frame f = any_frame(300, "port B alone");
      f.mask = 2'b10;
      env.host_send(f);
      early.push_back(f);
    end
    held = any_frame(100, "waits for A");
    env.host_send(held);
    env.host_send(any_frame(64, "behind the held frame"));
    env.cycles(4000);
    env.model.catch_up();
    check(env.tx[1].frames == 13, $sformatf(
          "admission: port B sent %0d frames while A was full, 13 expected", env.tx[1].frames));
    check(held.last_cycle < 0, "admission: a frame for both ports was taken with A's FIFO full");
    foreach (early[i])
      if (early[i].stall_cycles > extra_beat(early[i].length()) * (i < 8))
        env.fail($sformatf("admission: %s stalled the host %0d cycles with room in both FIFOs",
                           early[i].describe(), early[i].stall_cycles));
    env.scoreboard.keep_matched = 1;
    env.tx[0].stalled = 0;
    env.drain(20_000, "frames after A resumed");

    // The frames waiting in A's FIFO leave back to back once A is ready.
    begin
      jmm_frer_frame a_frames[$] = env.scoreboard.matched_frames[PORT_A];
      check(a_frames.size() >= 8, "admission: port A sent fewer than 8 frames");
      for (int i = 1; i < 8 && i < a_frames.size(); i++)
        check(a_frames[i].present_cycle == a_frames[i-1].last_cycle + 1, $sformatf(
              "admission: port A left %0d idle cycles before its frame %0d from a full FIFO",
              a_frames[i].present_cycle - a_frames[i-1].last_cycle - 1, i));
    end
    env.scoreboard.keep_matched = 0;
    env.scoreboard.matched_frames[PORT_A].delete();
    env.scoreboard.matched_frames[PORT_B].delete();
    env.scoreboard.matched_frames[OUT_HOST].delete();

    // Frame slots: 32 frames of 7 words each, then the next waits.
    env.tx[0].stalled = 1;
    b_before = env.tx[1].frames;
    for (int i = 0; i < TX_FIFO_FRAMES; i++)
      env.host_send(frame_to(194, station(1), -1, -1, "slot"));
    held = frame_to(194, station(1), -1, -1, "one over the slots");
    env.host_send(held);
    env.cycles(3000);
    check(env.tx[1].frames - b_before == TX_FIFO_FRAMES, $sformatf(
          "admission: port B sent %0d frames with A's frame slots full, %0d expected",
          env.tx[1].frames - b_before, TX_FIFO_FRAMES));
    check(held.last_cycle < 0, "admission: a frame was taken into a FIFO with no free slot");
    env.tx[0].stalled = 0;
    env.drain(20_000, "frames after the slots freed");
    env.gen_check(1);
  endtask

  // PORT RECEIVE AT EVERY LENGTH
  // Every length on one port, then the other, at line rate with host receive
  // always ready, where nothing may be dropped. Without gaps between frames
  // the host may fall behind, and a drop must then be a whole frame counted
  // as an overflow.
  task rx_every_length(bit no_gap);
    longint start;
    env.watchdog_limit = 1_500_000;
    if (no_gap) begin
      env.model.overflow_mode = jmm_frer_model::OVERFLOW_TOLERANT;
      env.model.gapless_short_may_drop = 1;
    end
    for (int port = 0; port < 2; port++) begin
      env.rx[port].spacing = no_gap ? jmm_frer_port_driver::NO_GAP : jmm_frer_port_driver::LINE_RATE;
      start = cycle_now();
      for (int length = MIN_LENGTH; length <= MAX_LENGTH; length++) begin
        int n = port == PORT_A ? length : MAX_LENGTH + MIN_LENGTH - length;
        feed_rx(port, any_frame(n, $sformatf("port %s", port_name(port))));
      end
      env.drain(600_000, $sformatf("every length on port %s", port_name(port)));
      $display("THROUGHPUT port %s receive%s: %0d frames in %0d cycles, %0d dropped as overflow",
               port_name(port), no_gap ? " without gaps" : " at line rate",
               MAX_LENGTH - MIN_LENGTH + 1, cycle_now() - start, env.scoreboard.dropped[port]);
    end
    if (!no_gap)
      check(env.scoreboard.dropped[0] + env.scoreboard.dropped[1] == 0,
            "receive at line rate dropped frames");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
    env.model.gapless_short_may_drop = 0;
  endtask

  // DAMAGED FRAMES
  // Bad, over-length and runt frames between good ones on both ports, some
  // with gaps inside. A bad frame carries a valid R-TAG of a recovering
  // stream and must not move its state.
  task rx_errors();
    env.sid_write(4, station(4), 0, 1);
    env.stream_config(4, env.cfg0_value(1, .history(8)));
    for (int port = 0; port < 2; port++) begin
      jmm_frer_frame f;
      env.rx[port].beat_gap_percent = 20;
      f = frame_to(300, station(4), -1, 30000, "bad, valid R-TAG");
      f.bad = 1;
      env.rx_send(port, f);
      for (int seq = 1; seq <= 3; seq++)
        env.rx_send(port, frame_to(100, station(4), -1, 10 * port + seq, "stream 4"));
      for (int i = 0; i < 10; i++) begin
        env.rx_send(port, any_frame($urandom_range(200, 14), "good"));
        f = any_frame($urandom_range(2000, 14), "bad");
        f.bad = 1;
        env.rx_send(port, f);
        env.rx_send(port, any_frame(MAX_LENGTH + 1 + $urandom_range(300 * i, 0), "over-length"));
        f = any_frame(MAX_LENGTH + 1 + i, "bad and over-length");
        f.bad = 1;
        env.rx_send(port, f);
        env.rx_send(port, any_frame(1 + i, "runt"));
        env.rx_send(port, any_frame(13 - i % 4, "runt"));
        f = any_frame(1 + i % 8, "bad runt");
        f.bad = 1;
        env.rx_send(port, f);
        env.rx_send(port, any_frame(MIN_LENGTH, "shortest"));
      end
      f = frame_to(64, station(4), -1, 30001, "bad, valid R-TAG");
      f.bad = 1;
      env.rx_send(port, f);
      env.rx_send(port, frame_to(100, station(4), -1, 10 * port + 4, "stream 4"));
      env.drain(60_000, $sformatf("damaged frames on port %s", port_name(port)));
      env.rx[port].beat_gap_percent = 0;
    end
  endtask

  // OVERFLOW UNDER A STALLED HOST
  // Host receive takes nothing while both buffers fill. Every frame that
  // does not fit is dropped whole and counted as an overflow, damaged frames
  // keep their own reason, and everything committed leaves once the host
  // resumes. The frame that fills the last words waits until the words the
  // over-length frame may have held are free again.
  task rx_overflow();
    int a_lengths[] = '{60, MAX_LENGTH, MAX_LENGTH, MAX_LENGTH, MAX_LENGTH - 40, MAX_LENGTH, 200, 2};
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_EXACT;
    env.hrx.stalled = 1;
    env.cycles(4);
    foreach (a_lengths[i]) begin
      env.rx_send(PORT_A, any_frame(a_lengths[i], "port A fill"));
    end
    begin
      jmm_frer_frame f = any_frame(500, "bad while full");
      f.bad = 1;
      env.rx_send(PORT_A, f);
      env.rx_send(PORT_A, any_frame(5, "runt while full"));
      env.rx_send(PORT_A, any_frame(MAX_LENGTH + 10, "over-length while full"));
      f = any_frame(96, "fills the last 3 words");
      f.gap_before = FREE_CYCLES + 1;
      env.rx_send(PORT_A, f);
      env.rx_send(PORT_A, any_frame(161, "6 words, overflow"));
    end
    for (int i = 0; i < 90; i++) env.rx_send(PORT_B, any_frame(65 + i % 32, "port B fill"));
    env.rx_send(PORT_B, any_frame(MAX_LENGTH, "port B overflow"));
    env.drain_stimulus();
    env.cycles(200);
    env.model.catch_up();
    check(env.scoreboard.matched[OUT_HOST] == 0, "host receive delivered a frame while stalled");
    env.check_counters("buffers full");
    env.hrx.stalled = 0;
    env.drain(40_000, "buffered frames");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
    for (int i = 0; i < 10; i++) env.rx_send(PORT_A, any_frame(MAX_LENGTH, "after the drain"));
    env.drain(20_000, "port A after the drain");
    for (int i = 0; i < 90; i++) env.rx_send(PORT_B, any_frame(65 + i % 32, "after the drain"));
  endtask

  // OVERSUBSCRIBED
  // Distinct traffic with no stream on both ports at line rate is twice what
  // host receive carries, so frames are dropped, each whole and counted.
  task rx_oversubscribed();
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_TOLERANT;
    for (int i = 0; i < 400; i++)
      for (int port = 0; port < 2; port++)
        env.rx_send(port, any_frame($urandom_range(400, 60), "oversubscribed"));
    env.drain(200_000, "oversubscribed traffic");
    $display("OVERSUBSCRIBED %0d frames dropped on A, %0d on B, %0d delivered",
             env.scoreboard.dropped[0], env.scoreboard.dropped[1],
             env.scoreboard.matched[OUT_HOST]);
    check(env.scoreboard.dropped[0] + env.scoreboard.dropped[1] > 0,
          "oversubscribed: no frame was dropped");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
  endtask

  // RESET AND RESYNCHRONISATION
  // A reset while one port's MAC is in the middle of a frame and the other
  // line is idle, then the same the other way round and with both lines
  // idle. The access in the first cycle out of reset is a TPID write or the
  // STATUS read. The rest of the cut frame and the first frame on an idle
  // line are each one resynchronisation drop.
  task reset_resync();
    for (int round = 0; round < 3; round++) begin
      jmm_frer_frame cut = null;
      jmm_frer_frame waiting;
      if (round < 2) begin
        cut = any_frame(MAX_LENGTH, "in mid-frame at the reset");
        env.rx_send(round, cut);
        while (cut.first_cycle < 0 || cycle_now() < cut.first_cycle + 40) env.cycles(1);
      end
      waiting = any_frame(120, "waits at host transmit through the reset");
      env.reset_assert();
      env.cycles(6);
      env.host_send(waiting);
      env.reset_release(round != 1);
      if (cut != null)
        check(cut.last_cycle > env.init_cycle + 4, "reset_resync: the cut frame ended too early");
      if (round != 1) begin
        env.check_read(REG_TPID, "written in the first cycle after reset");
        env.set_tpid(TPID_RESET);
      end
      for (int port = 0; port < 2; port++) begin
        env.rx_send(port, any_frame(64, "first frame after the reset"));
        for (int i = 0; i < 4; i++) env.rx_send(port, any_frame(60 + 50 * i, "after the reset"));
      end
      env.drain(20_000, $sformatf("traffic after reset %0d", round));
      env.check_counters($sformatf("after reset %0d", round));
      check(env.model.counters[CNT_RXA_RESYNC] == 1 && env.model.counters[CNT_RXA_RESYNC+8] == 1,
            "reset_resync: model did not count one resynchronisation drop per port");
    end
  endtask

  // Picks the release of a reset so that no frame in progress on a receive
  // line ends near the end of initialisation, where the specification leaves
  // open whether it is ignored or is the resynchronisation drop. New frames
  // wait until the block is initialised.
  jmm_frer_frame held[2][$];

  task reset_during_traffic(int min_hold);
    longint release_at;
    bit moved;
    env.reset_assert();
    for (int port = 0; port < 2; port++) begin
      held[port] = env.rx[port].pending;
      env.rx[port].flush();
    end
    release_at = cycle_now() + min_hold;
    do begin
      moved = 0;
      for (int port = 0; port < 2; port++) begin
        longint ends = env.rx[port].busy_until;
        if (ends >= release_at - 2 && ends <= release_at + INIT_CYCLES + 12) begin
          release_at = ends + 3;
          moved = 1;
        end
      end
    end while (moved);
    while (cycle_now() < release_at - 1) env.cycles(1);
    env.reset_release();
  endtask

  // Receive frames held back over a reset go out once the table is written
  // again.
  function void resend_held();
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < held[port].size(); i++) env.rx_send(port, held[port][i]);
      held[port].delete();
    end
  endfunction

  // RESET IN MID-TRAFFIC
  task reset_mid_traffic();
    for (int round = 0; round < 3; round++) begin
      program_random_streams();
      env.port_backpressure(80, 3);
      env.host_backpressure(70, 4);
      start_random_traffic(40, 30);
      env.cycles($urandom_range(3000, 400));
      reset_during_traffic($urandom_range(20, 2));
      program_random_streams();
      resend_held();
      start_random_traffic(20, 20);
      env.drain(100_000, $sformatf("traffic after reset %0d", round));
      env.check_counters($sformatf("after reset %0d", round));
    end
    env.port_backpressure(100);
    env.host_backpressure(100);
  endtask

  // RANDOM TRAFFIC
  // Streams of every kind, random lengths and gaps, backpressure on host
  // receive and both port outputs, damaged frames, duplicates, losses and
  // reordering between the paths, and a reset in mid-traffic.
  task random_traffic();
    int rounds = 4;
    env.watchdog_limit = 2_000_000;
    program_random_streams();
    for (int round = 0; round < rounds; round++) begin
      env.port_backpressure($urandom_range(100, 60), $urandom_range(4, 0));
      env.host_backpressure($urandom_range(100, 70), $urandom_range(4, 0));
      env.host.gap_percent = $urandom_range(30, 0);
      env.rx[0].beat_gap_percent = $urandom_range(10, 0);
      env.rx[1].beat_gap_percent = $urandom_range(10, 0);
      start_random_traffic(150, 120);
      if (round == 1 || round == 2) begin
        env.cycles($urandom_range(8000, 500));
        reset_during_traffic($urandom_range(30, 2));
        program_random_streams();
        resend_held();
        start_random_traffic(40, 40);
      end
      env.drain(400_000, $sformatf("random round %0d", round));
      env.check_counters($sformatf("random round %0d", round));
    end
    env.port_backpressure(100);
    env.host_backpressure(100);
    env.host.gap_percent = 0;
    env.rx[0].beat_gap_percent = 0;
    env.rx[1].beat_gap_percent = 0;
  endtask

  // Streams of the random tests. Generating streams 1 to 3, recovering
  // streams 10 to 13. A reset clears the table, so this runs after each.
  int rx_seq[4];

  task program_random_streams();
    env.sid_write(1, station(1), 1, 0, 0, 1, 2'b11);
    env.sid_write(2, station(2), 1, 0, 0, 0, 2'b01, 20);
    env.sid_write(3, station(3), 1, 0, 1, 0, 2'b10, 30);
    env.sid_write(10, station(10), 0, 1, 0, 1);
    env.sid_write(11, station(11), 0, 1, 0, 0, 2'b00, 40);
    env.sid_write(12, station(12), 0, 1, 1, 1);
    env.sid_write(13, station(13), 0, 1, 0, 1);
    for (int h = 10; h <= 12; h++)
      env.stream_config(h, env.cfg0_value(1, $urandom_range(1, 0), $urandom_range(32, 2),
                                          $urandom_range(1, 0), 0, 0, $urandom_range(1, 0)));
    env.stream_config(13, env.cfg0_value(0, .strip(1)));
    foreach (rx_seq[i]) rx_seq[i] = $urandom;
  endtask

  function jmm_frer_frame random_host_frame();
    int kind = $urandom_range(9, 0);
    int length = $urandom_range(10, 0) == 0 ? $urandom_range(MAX_LENGTH, 1000) :
        $urandom_range(300, MIN_LENGTH);
    jmm_frer_frame f;
    case (kind)
      0, 1: f = frame_to(length, station(1), -1, -1, "stream 1");
      2: f = frame_to(length < 16 ? 16 : length, station(2), 20, -1, "stream 2");
      3: f = frame_to(length < 16 ? 16 : length, station(99), 30, -1, "stream 3", station(3));
      4: f = frame_to(length < 18 ? 18 : length, station(1), -1, $urandom, "stream 1, R-TAG");
      default: begin
        f = any_frame(length, "no stream");
        f.mask = $urandom_range(3, 0);
      end
    endcase
    if ($urandom_range(40, 0) == 0 && length > 40) f.tuser_length = length + 8 * $urandom_range(2, 1);
    return f;
  endfunction

  // A frame of a recovering stream, on one or both paths
  function void random_stream_frames();
    int index = $urandom_range(3, 0);
    int handle = 10 + index;
    int length = $urandom_range(300, 60);
    int seq;
    jmm_frer_frame a, b;
    int choice = $urandom_range(9, 0);
    if (choice == 0) rx_seq[index] += $urandom_range(3, 2);
    else if (choice != 1) rx_seq[index]++;
    seq = rx_seq[index] & 16'hFFFF;
    case (handle)
      11: a = frame_to(length, station(11), 40, seq, "stream 11");
      12: a = frame_to(length, station(98), -1, seq, "stream 12", station(12));
      default: a = frame_to(length, station(handle), -1, $urandom_range(20, 0) == 0 ? -1 : seq,
                            $sformatf("stream %0d", handle));
    endcase
    b = a.copy();
    choice = $urandom_range(9, 0);
    if (choice != 0) env.rx_send(PORT_A, a);
    if (choice != 1) env.rx_send(PORT_B, b);
  endfunction

  function void random_receive_frame(int port);
    int choice = $urandom_range(99, 0);
    jmm_frer_frame f;
    if (choice < 3) begin
      f = any_frame($urandom_range(MAX_LENGTH, MIN_LENGTH), "bad");
      f.bad = 1;
    end else if (choice < 5) f = any_frame($urandom_range(MIN_LENGTH - 1, 1), "runt");
    else if (choice < 7) f = any_frame($urandom_range(2600, MAX_LENGTH + 1), "over-length");
    else f = any_frame($urandom_range(10, 0) == 0 ? $urandom_range(MAX_LENGTH, 300) :
                           $urandom_range(200, MIN_LENGTH), "no stream");
    env.rx_send(port, f);
  endfunction

  // Traffic queued at once. Receive spacing keeps the passed load well under
  // what host receive takes with its backpressure.
  task start_random_traffic(int host_frames, int receive_events);
    env.rx[0].extra_gap_max = 120;
    env.rx[1].extra_gap_max = 120;
    for (int i = 0; i < host_frames; i++) env.host_send(random_host_frame());
    for (int i = 0; i < receive_events; i++) begin
      if ($urandom_range(1, 0)) random_stream_frames();
      else random_receive_frame($urandom_range(1, 0));
    end
  endtask

  // STREAM IDENTIFICATION
  // Null stream and source address with VLAN keys, untagged entries, the
  // lowest matching index, and the transmit and receive bits, on host
  // transmit and both receive ports. Entry 3 is never configured, so its
  // frames are stale.
  task sid_keys();
    int entries[] = '{3, 5, 6, 7, 9, 10, 12, 20, 21};
    env.sid_write(5, station(1), 1, 1, 0, 1, 2'b01);
    env.sid_write(6, station(2), 1, 0, 1, 0, 2'b10, 100);
    env.sid_write(7, station(1), 0, 1, 0, 0, 2'b11, 100);
    env.sid_write(3, station(3), 0, 1);
    env.sid_write(9, station(3), 1, 0, 0, 1, 2'b11);
    env.sid_write(10, station(4), 1, 0, 0, 1, 2'b01);
    env.sid_write(12, station(4), 1, 0, 0, 1, 2'b10);
    env.sid_write(20, station(5), 1, 1, 0, 1, 2'b11, 0, 0);
    env.sid_write(21, station(6), 1, 1, 1, 1, 2'b11);
    env.stream_config(5, env.cfg0_value(0));
    env.stream_config(7, env.cfg0_value(0));
    env.stream_config(21, env.cfg0_value(0, .strip(1)));

    for (int i = 0; i < 3; i++) begin
      int length = 64 + 40 * i;
      env.host_send(frame_to(length, station(1), -1, -1, "DA 1, entry 5"));
      env.host_send(frame_to(length, station(1), 100, -1, "DA 1 VLAN 100, no transmit entry"));
      env.host_send(frame_to(length, station(50), 100, -1, "SA 2 VLAN 100, entry 6", station(2)));
      env.host_send(frame_to(length, station(50), 101, -1, "SA 2 VLAN 101", station(2)));
      env.host_send(frame_to(length, station(50), -1, -1, "SA 2 untagged", station(2)));
      env.host_send(frame_to(length, station(2), 100, -1, "DA 2 VLAN 100"));
      env.host_send(frame_to(length, station(3), -1, -1, "DA 3, entry 9"));
      env.host_send(frame_to(length, station(4), -1, -1, "DA 4, entry 10 over 12"));
      env.host_send(frame_to(length, station(5), -1, -1, "DA 5, invalid entry"));
      env.host_send(frame_to(length, station(51), -1, -1, "SA 6, entry 21", station(6)));
      env.host_send(frame_to(length, station(6), -1, -1, "DA 6"));
      for (int port = 0; port < 2; port++) begin
        env.rx_send(port, frame_to(length, station(1), -1, 10 + i, "DA 1, entry 5"));
        env.rx_send(port, frame_to(length, station(1), -1, -1, "DA 1 untagged, entry 5"));
        env.rx_send(port, frame_to(length, station(1), 100, -1, "DA 1 VLAN 100, entry 7"));
        env.rx_send(port, frame_to(length, station(1), 100, 20 + i, "DA 1 VLAN 100 R-TAG, entry 7"));
        env.rx_send(port, frame_to(length, station(1), 200, 20 + i, "DA 1 VLAN 200"));
        env.rx_send(port, frame_to(length, station(3), -1, 30 + i, "DA 3, stale entry 3"));
        env.rx_send(port, frame_to(length, station(4), -1, 40 + i, "DA 4, transmit only"));
        env.rx_send(port, frame_to(length, station(5), -1, 50 + i, "DA 5, invalid entry"));
        env.rx_send(port, frame_to(length, station(52), -1, 60 + i, "SA 6, entry 21", station(6)));
        env.rx_send(port, frame_to(length, station(53), 100, 70 + i, "SA 2 VLAN 100, transmit only",
                                   station(2)));
        env.rx_send(port, frame_to(18 + i, station(54), -1, 80 + i, "SA 6, short of stripping",
                                   station(6)));
      end
      env.drain(40_000, $sformatf("identification round %0d", i));
    end
    foreach (entries[i]) env.sid_check(entries[i]);
    for (int h = 5; h <= 12; h++) env.gen_check(h);
    env.gen_check(21);
  endtask

  // TPID REGISTER
  // The VLAN tag, the VID and the R-TAG place follow the TPID register, on
  // host transmit and on receive.
  task sid_tpid();
    bit [15:0] values[] = '{16'h88A8, 16'h9100, TPID_RESET};
    env.sid_write(1, station(1), 1, 1, 0, 0, 2'b11, 100);
    env.sid_write(2, station(2), 1, 1, 0, 1, 2'b11);
    env.stream_config(1, env.cfg0_value(0, .strip(1)));
    env.stream_config(2, env.cfg0_value(0, .strip(1)));
    foreach (values[v]) begin
      bit [15:0] other = values[(v+1)%values.size()];
      env.set_tpid(values[v]);
      env.check_read(REG_TPID);
      for (int i = 0; i < 4; i++) begin
        int length = 60 + 70 * i;
        jmm_frer_frame f;
        f = jmm_frer_frame::build(length, station(1), HOST_ADDRESS, 100, -1, values[v]);
        f.what = "VLAN with the TPID, entry 1";
        env.host_send(f);
        f = jmm_frer_frame::build(length, station(1), HOST_ADDRESS, 100, -1, other);
        f.what = "tag of another TPID";
        env.host_send(f);
        f = jmm_frer_frame::build(length, station(2), HOST_ADDRESS, 100, -1, other);
        f.what = "tag of another TPID, untagged entry 2";
        env.host_send(f);
        for (int port = 0; port < 2; port++) begin
          f = jmm_frer_frame::build(length, station(1), PEER_ADDRESS, 100, i, values[v]);
          f.what = "VLAN R-TAG at 16, entry 1";
          env.rx_send(port, f);
          f = jmm_frer_frame::build(length, station(2), PEER_ADDRESS, 100, i, other);
          f.what = "tag of another TPID, 0xF1C1 at 16";
          env.rx_send(port, f);
          f = jmm_frer_frame::build(length, station(2), PEER_ADDRESS, -1, i, values[v]);
          f.what = "untagged, R-TAG at 12";
          env.rx_send(port, f);
        end
      end
      env.drain(30_000, $sformatf("TPID %04h", values[v]));
    end
    env.gen_check(1);
    env.gen_check(2);
  endtask

  // TABLE COMMIT IN MID-FRAME
  // Entry 5 is recommitted from stream X to stream Y while long frames of X,
  // already identified, are arriving on both ports and earlier frames of X
  // wait in both buffers behind a stalled host. The long frames are stale,
  // the buffered ones keep their decisions, and Y starts from TakeAny.
  task sid_commit_mid_frame();
    jmm_frer_frame long_a, long_b;
    env.sid_write(5, station(20), 0, 1);
    env.stream_config(5, env.cfg0_value(1, .history(8)));
    for (int seq = 1; seq <= 4; seq++) begin
      env.rx_send(PORT_A, frame_to(100, station(20), -1, seq, "X"));
      env.rx_send(PORT_B, frame_to(100, station(20), -1, seq, "X"));
    end
    env.drain(10_000, "stream X");

    env.hrx.stalled = 1;
    for (int seq = 5; seq <= 8; seq++) begin
      env.rx_send(PORT_A, frame_to(200, station(20), -1, seq, "X, buffered"));
      env.rx_send(PORT_B, frame_to(200, station(20), -1, seq, "X, buffered"));
    end
    long_a = frame_to(MAX_LENGTH, station(20), -1, 9, "X, long");
    long_b = frame_to(MAX_LENGTH, station(20), -1, 9, "X, long");
    env.rx_send(PORT_A, long_a);
    env.rx_send(PORT_B, long_b);
    while (long_a.first_cycle < 0 || long_b.first_cycle < 0) env.cycles(1);
    while (cycle_now() < long_a.first_cycle + 30 || cycle_now() < long_b.first_cycle + 30)
      env.cycles(1);
    env.sid_write(5, station(21), 0, 1);
    env.stream_config(5, env.cfg0_value(1, .history(8)));
    check(long_a.last_cycle > cycle_now() && long_b.last_cycle > cycle_now(),
          "sid_commit_mid_frame: the long frames ended before the commit was done");
    env.drain_stimulus();
    env.cycles(100);
    env.hrx.stalled = 0;
    env.drain(20_000, "frames across the commit");

    for (int seq = 100; seq <= 104; seq++) begin
      env.rx_send(PORT_A, frame_to(80, station(21), -1, seq, "Y"));
      env.rx_send(PORT_B, frame_to(80, station(21), -1, seq, "Y"));
      env.rx_send(PORT_A, frame_to(80, station(20), -1, seq, "X, no entry now"));
    end
    env.drain(10_000, "stream Y");

    // A frame identified after a commit and operated before the record is
    // written again is stale as well.
    env.sid_write(5, station(22), 0, 1);
    env.rx_send(PORT_A, frame_to(90, station(22), -1, 1, "Z before its configuration"));
    env.drain(5_000, "stream Z before its configuration");
    env.stream_config(5, env.cfg0_value(1, .history(8)));
    env.rx_send(PORT_B, frame_to(90, station(22), -1, 2, "Z"));
    env.drain(5_000, "stream Z");
    env.sid_check(5);
  endtask

  // LATENCY ON AN IDLE BLOCK
  // Single frames, each on an idle block. Host transmit first beat to port
  // first beat, and port receive last beat to host receive first beat.
  task latency_idle();
    longint worst_tx = 0;
    longint worst_rx = 0;
    env.sid_write(1, station(1), 1, 1, 0, 1, 2'b11);
    env.stream_config(1, env.cfg0_value(0, .strip(1)));
    env.scoreboard.keep_matched = 1;
    for (int i = 0; i < 24; i++) begin
      if (i % 2) env.host_send(frame_to(MIN_LENGTH + 83 * i, station(1), -1, -1, "tagged"));
      else env.host_send(any_frame(MIN_LENGTH + 83 * i, "untagged"));
      env.drain(5_000, "latency frame");
      env.cycles(i % 5);
    end
    for (int out = 0; out < 2; out++)
      for (int i = 0; i < env.scoreboard.matched_frames[out].size(); i++)
        if (env.scoreboard.matched_frames[out][i].latency > worst_tx)
          worst_tx = env.scoreboard.matched_frames[out][i].latency;
    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 0)
        env.rx_send(i % 2, frame_to(MIN_LENGTH + 6 + 81 * i, station(1), -1, i, "stripped"));
      else env.rx_send(i % 2, any_frame(MIN_LENGTH + 81 * i, "plain"));
      env.drain(5_000, "latency frame");
      env.cycles(i % 5);
    end
    for (int i = 0; i < env.scoreboard.matched_frames[OUT_HOST].size(); i++)
      if (env.scoreboard.matched_frames[OUT_HOST][i].latency > worst_rx)
        worst_rx = env.scoreboard.matched_frames[OUT_HOST][i].latency;
    $display("LATENCY host transmit first beat to port first beat: at most %0d cycles (bound %0d)",
             worst_tx, HTX_LATENCY_BOUND);
    $display("LATENCY port receive last beat to host receive first beat: at most %0d cycles (bound %0d)",
             worst_rx, HRX_LATENCY_BOUND);
    check(env.scoreboard.matched_frames[0].size() + env.scoreboard.matched_frames[1].size() == 48,
          "latency_idle: port frames missing");
    check(worst_tx <= HTX_LATENCY_BOUND, $sformatf(
          "host transmit latency %0d cycles over the bound of %0d", worst_tx, HTX_LATENCY_BOUND));
    check(worst_rx <= HRX_LATENCY_BOUND, $sformatf(
          "port receive latency %0d cycles over the bound of %0d", worst_rx, HRX_LATENCY_BOUND));
    env.scoreboard.keep_matched = 0;
  endtask

  // BACK-TO-BACK HOST RECEIVE
  // Both buffers are filled behind a stalled host with passed frames,
  // stripped frames and discarded duplicates between them. Once the host
  // takes one beat a cycle, passed frames follow with at most one idle cycle,
  // plus one for each discarded frame between them in issue order.
  task hrx_back_to_back();
    jmm_frer_frame seen[$];
    int worst = 0;
    env.sid_write(2, station(2), 0, 1);
    env.stream_config(2, env.cfg0_value(1, .history(16), .strip(1)));
    env.hrx.stalled = 1;
    for (int i = 0; i < 40; i++) begin
      int length = $urandom_range(150, MIN_LENGTH);
      if (i % 3 == 0) begin
        env.rx_send(PORT_A, frame_to(length < 20 ? 20 : length, station(2), -1, i, "stream 2"));
        env.rx_send(PORT_B, frame_to(length < 20 ? 20 : length, station(2), -1, i, "duplicate"));
      end else begin
        env.rx_send(PORT_A, any_frame(length, "plain"));
        env.rx_send(PORT_B, any_frame($urandom_range(150, MIN_LENGTH), "plain"));
      end
    end
    env.drain_stimulus();
    env.cycles(100);
    env.scoreboard.keep_matched = 1;
    env.hrx.stalled = 0;
    env.drain(20_000, "buffered frames");
    seen = env.scoreboard.matched_frames[OUT_HOST];
    for (int i = 1; i < seen.size(); i++) begin
      int idle = seen[i].present_cycle - seen[i-1].last_cycle - 1;
      int allowed = 1 + seen[i].discards_before;
      if (idle > worst) worst = idle;
      if (idle > allowed)
        env.fail($sformatf("host receive left %0d idle cycles before %s, %0d allowed", idle,
                           seen[i].source.describe(), allowed));
    end
    $display("BACK_TO_BACK %0d frames, at most %0d idle cycles between them", seen.size(), worst);
    check(seen.size() > 60, "hrx_back_to_back: too few frames delivered");
    env.scoreboard.keep_matched = 0;
  endtask

  // SHORT FRAMES
  // A frame of 14 or 15 octets, with octets 12 and 13 set to the TPID when
  // asked. Octet 14, where there is one, holds VID 0.
  function jmm_frer_frame short_frame(int length, bit [47:0] da, bit with_tpid, string what);
    jmm_frer_frame f = frame_to(length, da, -1, -1, what);
    if (with_tpid) begin
      f.put16(12, env.model.tpid);
      if (length > 14) f.data[14] = 8'h00;
    end
    return f;
  endfunction

  // SHORT FRAMES ON THE RECEIVE PORTS
  // Frames of 14 and 15 octets are identified at their last beat and are
  // never VLAN tagged. Entries 2 and 4 are VLAN entries of VID 0 ahead of the
  // untagged entries 3 and 5 of the same address, so a short frame with the
  // TPID must still take entry 3 or 5. Stream 3 passes tagless frames,
  // stream 5 discards them, and station 32 has no entry. Each short frame is
  // followed by stream 6 on both ports, and then come runs at line rate on
  // both ports. Stream 6 frames of 18 to 25 octets are stripped only from 20
  // octets on.
  task rx_short_frames();
    bit [47:0] stations[3] = '{station(30), station(31), station(32)};
    string kinds[3] = '{"entry 3, passes", "entry 5, discarded", "no entry"};
    int seq = 0;
    env.sid_write(2, station(30), 0, 1, 0, 0, 2'b00, 0);
    env.sid_write(3, station(30), 0, 1, 0, 1);
    env.sid_write(4, station(31), 0, 1, 0, 0, 2'b00, 0);
    env.sid_write(5, station(31), 0, 1, 0, 1);
    env.sid_write(6, station(33), 0, 1, 0, 1);
    env.stream_config(2, env.cfg0_value(1, .take_no_sequence(1)));
    env.stream_config(3, env.cfg0_value(1, .take_no_sequence(1), .strip(1)));
    env.stream_config(4, env.cfg0_value(1, .take_no_sequence(1)));
    env.stream_config(5, env.cfg0_value(1, .strip(1)));
    env.stream_config(6, env.cfg0_value(1, .history(8), .strip(1)));

    // One at a time
    for (int port = 0; port < 2; port++)
      for (int length = MIN_LENGTH; length <= MIN_LENGTH + 1; length++)
        for (int with_tpid = 0; with_tpid < 2; with_tpid++)
          for (int k = 0; k < 3; k++) begin
            string what = $sformatf("port %s, %0d octets%s, %s", port_name(port), length,
                                    with_tpid ? " with the TPID" : "", kinds[k]);
            env.rx_send(port, short_frame(length, stations[k], with_tpid, what));
            seq++;
            for (int p = 0; p < 2; p++) begin
              env.rx_send(p, frame_to(64, station(33), -1, seq, "stream 6 after a short frame"));
              env.rx_send(p, any_frame(100, "plain after a short frame"));
            end
            env.drain(5_000, what);
          end

    // Line rate on both ports
    for (int i = 0; i < 48; i++) begin
      if (i % 4 == 3) seq++;
      for (int p = 0; p < 2; p++) begin
        env.rx_send(p, short_frame(MIN_LENGTH + (i / 3) % 2, stations[(i+p)%3], (i / 6) % 2,
                                   "line rate"));
        if (i % 4 == 3)
          env.rx_send(p, frame_to(18 + (i / 4) % 8, station(33), -1, seq, "stream 6, 18 to 25 octets"));
      end
    end
    env.drain(20_000, "short frames at line rate");
  endtask

  // SHORT FRAMES BACK TO BACK
  // Port B sends runs without gaps. One frame in three passes and the others
  // are stale frames of entry 5, whose record is never written, so a frame
  // dropped at the port changes no recovery state. Frames under 33 octets
  // may outrun identification and be dropped as overflows, which the model
  // cannot tell apart, so each of their runs is judged by counting: every
  // frame is committed or counted as an overflow, every committed frame is
  // delivered or counted stale, and delivered frames match the passed ones
  // in order. The run's port B counters are then cleared. Frames of 33 to
  // 40 octets without gaps, with stream 6 among the passed ones, must all
  // be taken.
  task rx_short_back_to_back();
    int seq = 0;
    int dropped;
    env.sid_write(5, station(31), 0, 1, 0, 1);
    env.sid_write(6, station(33), 0, 1, 0, 1);
    env.stream_config(6, env.cfg0_value(1, .history(8), .strip(1)));
    env.model.gapless_short_may_drop = 1;
    env.rx[PORT_B].spacing = jmm_frer_port_driver::NO_GAP;

    short_run(MIN_LENGTH, MIN_LENGTH + 1, 96);
    short_run(16, GAPLESS_MIN_LENGTH - 1, 96);

    // Long enough to be identified in time
    dropped = env.scoreboard.dropped[PORT_B];
    for (int i = 0; i < 96; i++) begin
      int length = GAPLESS_MIN_LENGTH + i % 8;
      if (i % 3 != 0) env.rx_send(PORT_B, frame_to(length, station(31), -1, -1, "gapless, stale"));
      else if (i % 2 == 0) env.rx_send(PORT_B, frame_to(length, station(32), -1, -1, "gapless, no entry"));
      else env.rx_send(PORT_B, frame_to(length, station(33), -1, seq++, "gapless, stream 6"));
    end
    env.drain(10_000, "frames of 33 octets or more without gaps");
    check(env.scoreboard.dropped[PORT_B] == dropped,
          "rx_short_back_to_back: a frame of 33 octets or more was dropped");
    env.check_counters("after frames of 33 octets or more without gaps");

    env.model.gapless_short_may_drop = 0;
    env.rx[PORT_B].spacing = jmm_frer_port_driver::LINE_RATE;
    for (int i = 0; i < 4; i++)
      for (int p = 0; p < 2; p++)
        env.rx_send(p, frame_to(64, station(33), -1, seq + i, "stream 6 after the runs"));
    env.drain(5_000, "stream 6 after the runs");
  endtask

  // One run of short frames on port B without gaps, judged by counting
  task short_run(int shortest, int longest, int count);
    int counters[4];
    bit [31:0] opening[4];
    bit [31:0] closing[4];
    int delta[4];
    int passes = 0;
    int delivered = env.scoreboard.matched[OUT_HOST];
    int dropped = env.scoreboard.dropped[PORT_B];
    string what = $sformatf("%0d to %0d octets without gaps", shortest, longest);
    counters = '{rx_counter(PORT_B, CNT_RXA_FRAME), rx_counter(PORT_B, CNT_RXA_OVERFLOW),
                 rx_counter(PORT_B, CNT_RXA_STALE), CNT_HRX_FRAME};
    foreach (counters[k]) env.read(REG_COUNTER_BASE + 4 * counters[k], opening[k]);

    for (int i = 0; i < count; i++) begin
      int length = shortest + i % (longest - shortest + 1);
      bit with_tpid = length < 16 && (i / 2) % 2;
      if (i % 3 == 0) begin
        env.rx_send(PORT_B, short_frame_any(length, station(32), with_tpid, "gapless, no entry"));
        passes++;
      end else
        env.rx_send(PORT_B, short_frame_any(length, station(31), with_tpid, "gapless, stale"));
    end
    env.drain(10_000, what);
    delivered = env.scoreboard.matched[OUT_HOST] - delivered;
    dropped = env.scoreboard.dropped[PORT_B] - dropped;

    foreach (counters[k]) begin
      env.read(REG_COUNTER_BASE + 4 * counters[k], closing[k]);
      delta[k] = closing[k] - opening[k];
    end
    $display("SHORT_RUN %s: %0d frames, %0d passed of which %0d delivered, RXB_FRAME %0d RXB_OVERFLOW %0d RXB_STALE %0d HRX_FRAME %0d",
             what, count, passes, delivered, delta[0], delta[1], delta[2], delta[3]);
    check(delivered + dropped == passes,
          $sformatf("rx_short_back_to_back, %s: %0d of %0d passed frames delivered and %0d missing",
                    what, delivered, passes, dropped));
    check(delta[0] + delta[1] == count,
          $sformatf("rx_short_back_to_back, %s: %0d committed and %0d overflows for %0d frames",
                    what, delta[0], delta[1], count));
    check(delta[1] >= dropped && delta[1] <= dropped + count - passes,
          $sformatf("rx_short_back_to_back, %s: %0d overflows with %0d passed frames missing",
                    what, delta[1], dropped));
    check(delta[2] + delivered == delta[0],
          $sformatf("rx_short_back_to_back, %s: %0d committed, %0d stale and %0d delivered",
                    what, delta[0], delta[2], delivered));
    check(delta[3] == delivered,
          $sformatf("rx_short_back_to_back, %s: HRX_FRAME counted %0d for %0d delivered", what,
                    delta[3], delivered));

    // The model cannot know which stale frames were dropped.
    for (int k = 0; k < 3; k++) env.write(REG_COUNTER_BASE + 4 * counters[k], 0);
    env.check_counters($sformatf("after the run of %s", what));
  endtask

  // A frame of any length with octets 12 and 13 set to the TPID when asked
  function jmm_frer_frame short_frame_any(int length, bit [47:0] da, bit with_tpid, string what);
    return length <= MIN_LENGTH + 1 ? short_frame(length, da, with_tpid, what) :
        frame_to(length, da, -1, -1, what);
  endfunction

  // SHORT FRAMES ON HOST TRANSMIT
  // Entry 2 is a VLAN entry of VID 0 ahead of the untagged entry 3 of the
  // same address, so a short frame with the TPID takes entry 3 and gets its
  // R-TAG at octet 12. Unmatched short frames go unchanged to their tuser
  // mask. The port outputs are looped back, where stream 5 recovers the
  // tagged copies of 20 and 21 octets and strips them back to 14 and 15.
  // Each short frame is followed by a frame of stream 3 and by stream 6 on
  // both receive ports. A run of short frames at one beat a cycle, without
  // the loop, may hold the host only for the tagged-frame allowance.
  task htx_short_frames();
    jmm_frer_frame sent[$];
    bit is_tagged[$];
    int seq = 0;
    env.sid_write(2, station(40), 1, 0, 0, 0, 2'b10, 0);
    env.sid_write(3, station(40), 1, 0, 0, 1, 2'b11);
    env.sid_write(5, station(40), 0, 1, 0, 1);
    env.sid_write(6, station(42), 0, 1, 0, 1);
    env.stream_config(5, env.cfg0_value(1, .history(16), .strip(1)));
    env.stream_config(6, env.cfg0_value(1, .history(8), .strip(1)));
    env.tx[0].loop_to = env.rx[0];
    env.tx[1].loop_to = env.rx[1];
    for (int length = MIN_LENGTH; length <= MIN_LENGTH + 1; length++)
      for (int with_tpid = 0; with_tpid < 2; with_tpid++)
        for (int matched = 0; matched < 2; matched++)
          for (int mask = 1; mask <= 3; mask++) begin
            string what = $sformatf("%0d octets%s, %s", length, with_tpid ? " with the TPID" : "",
                                    matched ? "entry 3" : $sformatf("no entry, mask %02b", mask));
            jmm_frer_frame f = short_frame(length, matched ? station(40) : station(41), with_tpid,
                                           what);
            f.mask = mask;
            env.host_send(f);
            env.host_send(frame_to(64, station(40), -1, -1, "stream 3 after a short frame"));
            seq++;
            for (int p = 0; p < 2; p++)
              env.rx_send(p, frame_to(80, station(42), -1, seq, "stream 6 after a short host frame"));
            env.drain(5_000, what);
          end
    env.tx[0].loop_to = null;
    env.tx[1].loop_to = null;
    env.gen_check(2);
    env.gen_check(3);

    // One beat a cycle
    for (int i = 0; i < 64; i++) begin
      jmm_frer_frame f = short_frame(MIN_LENGTH + i % 2, (i / 2) % 2 ? station(40) : station(41),
                                     (i / 4) % 2, "run at one beat a cycle");
      f.mask = 2'b11;
      env.host_send(f);
      sent.push_back(f);
      is_tagged.push_back((i / 2) % 2);
    end
    env.drain(10_000, "short host frames at one beat a cycle");
    check_host_stalls(sent, is_tagged, "short host frames");
    env.gen_check(3);
  endtask

  // RECEIVE BUFFER FRAME LIMIT
  // Host receive takes nothing while stream 7 arrives on both paths, one
  // word a frame. Port A's copies pass and port B's are discarded. Port A's
  // sequence 0 heads host receive, and host receive takes the decisions of
  // DECISIONS_AHEAD passed frames with it, so port B's copies of sequence 0
  // to 3 are skipped and every later one waits behind a passed frame of port
  // A that cannot be taken. Port A then holds 126 frames and drops the rest
  // as overflows. Port B takes the copies of the sequences that port A
  // dropped, which now pass, until it too holds 126 frames, and drops the
  // rest. Both buffers full hold 252 decisions, so every committed frame is
  // operated, software operations complete within their bound and the
  // millisecond ticks reset the stream. Once one frame has left, the next
  // passed frame's decision is taken and port B's copy of sequence 4 is
  // skipped, so each port takes one more frame.
  task rx_frame_cap();
    bit [31:0] value;
    bit [31:0] resets;
    jmm_frer_frame f;
    int extra = DECISIONS_AHEAD + 2;
    int expect_frames[2] = '{RX_BUFFER_FRAMES, RX_BUFFER_FRAMES + DECISIONS_AHEAD};
    int expect_overflows[2] = '{extra, extra - DECISIONS_AHEAD};
    env.watchdog_limit = 1_500_000;
    env.sid_write(7, station(7), 0, 1, 0, 1);
    env.stream_config(7, env.cfg0_value(1, .history(32), .reset_ms(2)));
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_EXACT;
    env.hrx.stalled = 1;
    env.cycles(4);

    // One word a frame
    for (int seq = 0; seq < RX_BUFFER_FRAMES + extra; seq++)
      for (int p = 0; p < 2; p++)
        env.rx_send(p, frame_to(24 + seq % 8, station(7), -1, seq, "stream 7"));
    env.drain_stimulus();
    env.cycles(200);
    env.model.catch_up();
    check(env.scoreboard.matched[OUT_HOST] == 0, "rx_frame_cap: host receive delivered while stalled");
    for (int p = 0; p < 2; p++)
      check(env.model.counters[rx_counter(p, CNT_RXA_FRAME)] == expect_frames[p] &&
            env.model.counters[rx_counter(p, CNT_RXA_OVERFLOW)] == expect_overflows[p],
            $sformatf("rx_frame_cap: model expects %0d frames and %0d overflows on port %s",
                      env.model.counters[rx_counter(p, CNT_RXA_FRAME)],
                      env.model.counters[rx_counter(p, CNT_RXA_OVERFLOW)], port_name(p)));
    env.check_counters("both buffers at the frame limit");

    // Recovery with both buffers full
    env.apb.ind_spacing = IND_CMD_SPACING;
    env.ind_read(7, SEL_ST0, value);
    for (int k = 0; k < STREAM_COUNTERS; k++) env.ind_read(7, SEL_COUNTER + k, value);
    env.ind_read(7, SEL_COUNTER + 6, resets);
    for (int p = 0; p < 2; p++) env.rx_send(p, any_frame(64, "while full"));
    env.drain_stimulus();
    while (cycle_now() < env.model.init_hi + 2 * MILLISECOND_CYCLES + TICK_SPREAD_CYCLES + 100)
      env.cycles(100);
    env.ind_read(7, SEL_ST0, value);
    env.ind_read(7, SEL_COUNTER + 6, value);
    check(value == resets + 1, "rx_frame_cap: stream 7 did not reset on its ticks with both buffers full");
    env.apb.ind_spacing = 0;
    env.check_counters("ticks with both buffers full");

    // One frame leaves.
    env.hrx.frames_before_stall = 1;
    env.hrx.stalled = 0;
    while (env.hrx.frames == 0) env.cycles(1);
    for (int p = 0; p < 2; p++) begin
      f = any_frame(24, "in the place of a frame that left or was skipped");
      f.start_cycle = env.hrx.last_end + FREE_CYCLES + 1;
      env.rx_send(p, f);
    end
    env.drain_stimulus();
    env.cycles(100);
    env.model.catch_up();
    for (int p = 0; p < 2; p++)
      check(env.model.counters[rx_counter(p, CNT_RXA_FRAME)] == expect_frames[p] + 1,
            $sformatf("rx_frame_cap: model expects %0d frames on port %s after one left",
                      env.model.counters[rx_counter(p, CNT_RXA_FRAME)], port_name(p)));
    env.check_counters("one frame left");
    env.hrx.frames_before_stall = -1;
    env.hrx.stalled = 0;
    env.drain(20_000, "frames at the limit");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;

    for (int seq = 200; seq < 210; seq++)
      for (int p = 0; p < 2; p++)
        env.rx_send(p, frame_to(64, station(7), -1, seq, "stream 7 after the drain"));
    env.drain(10_000, "stream 7 after the drain");
  endtask

  // RECEIVE BUFFER WORDS FREED
  // Port A's buffer is filled to 256 words behind a stalled host, and one
  // word more overflows. Once the first frame has left, its 63 words are
  // free FREE_CYCLES after its last beat, where a frame needing all of them
  // arrives, and one word more overflows again.
  task rx_buffer_free();
    jmm_frer_frame f;
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_EXACT;
    env.hrx.stalled = 1;
    env.cycles(4);

    for (int i = 0; i < 4; i++) env.rx_send(PORT_A, any_frame(MAX_LENGTH, "63 words"));
    env.rx_send(PORT_A, any_frame(4 * WORD_OCTETS, "4 words"));
    env.rx_send(PORT_A, any_frame(MIN_LENGTH, "one word over"));
    env.drain_stimulus();
    env.cycles(100);
    env.model.catch_up();
    check(env.model.counters[CNT_RXA_OVERFLOW] == 1, "rx_buffer_free: model expects no overflow");
    env.check_counters("port A buffer full");

    env.hrx.frames_before_stall = 1;
    env.hrx.stalled = 0;
    while (env.hrx.frames < 1) env.cycles(1);
    f = any_frame(MAX_LENGTH, "in freed words");
    f.start_cycle = env.hrx.last_end + FREE_CYCLES + 1;
    env.rx_send(PORT_A, f);
    env.rx_send(PORT_A, any_frame(MIN_LENGTH, "one word over again"));
    env.drain_stimulus();
    env.cycles(100);
    env.model.catch_up();
    check(env.model.counters[CNT_RXA_OVERFLOW] == 2, "rx_buffer_free: model expects no second overflow");
    env.check_counters("freed words taken");
    env.hrx.frames_before_stall = -1;
    env.hrx.stalled = 0;
    env.drain(20_000, "buffered frames");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
  endtask

  // DISCARDED FRAMES IN THE BUFFER
  // Port B's frame of stream 7 is at the head of a stalled host receive.
  // Behind it port A's three duplicates of it are skipped, because no passed
  // frame of port A is ahead of them, so port A then takes four plain frames
  // of 63 words and one of 4 words, 256 words in all, and one word more
  // overflows. Two frames then leave and host receive stalls again with port
  // A's second plain frame leaving. A duplicate of 63 words taken in the
  // freed words is not skipped while buffer A has not read the passed frames
  // of port A ahead of it, so it keeps its words and a frame sent after its
  // decision bound still overflows.
  task rx_discard_words();
    jmm_frer_frame f, over;
    env.sid_write(7, station(7), 0, 1, 0, 1);
    env.stream_config(7, env.cfg0_value(1, .history(32)));
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_EXACT;
    env.hrx.stalled = 1;
    env.cycles(4);

    // Behind a passed frame of the other port
    env.rx_send(PORT_B, frame_to(100, station(7), -1, 1, "stream 7, head of host receive"));
    for (int i = 0; i < 3; i++)
      env.rx_send(PORT_A, frame_to(MAX_LENGTH, station(7), -1, 1, "stream 7 duplicate, 63 words"));
    for (int i = 0; i < 4; i++) env.rx_send(PORT_A, any_frame(MAX_LENGTH, "plain, 63 words"));
    env.rx_send(PORT_A, any_frame(4 * WORD_OCTETS, "plain, 4 words"));
    env.rx_send(PORT_A, any_frame(MIN_LENGTH, "one word over"));
    env.drain_stimulus();
    env.cycles(100);
    env.model.catch_up();
    check(env.model.counters[CNT_RXA_OVERFLOW] == 1 && env.model.counters[CNT_RXA_FRAME] == 8,
          $sformatf("rx_discard_words: model expects %0d frames and %0d overflows on port A",
                    env.model.counters[CNT_RXA_FRAME], env.model.counters[CNT_RXA_OVERFLOW]));
    env.check_counters("port A buffer full");

    // Behind passed frames of the same port
    env.hrx.frames_before_stall = 2;
    env.hrx.stalled = 0;
    while (env.hrx.frames < 2) env.cycles(1);
    f = frame_to(MAX_LENGTH, station(7), -1, 1, "stream 7 duplicate in freed words, 63 words");
    f.start_cycle = env.hrx.last_end + FREE_CYCLES + 1;
    over = any_frame(MIN_LENGTH, "after the duplicate's decision");
    over.start_cycle = f.start_cycle + f.beats() + DECISION_CYCLES + FREE_CYCLES;
    env.rx_send(PORT_A, f);
    env.rx_send(PORT_A, over);
    env.drain_stimulus();
    env.cycles(100);
    env.model.catch_up();
    check(env.model.counters[CNT_RXA_OVERFLOW] == 2 && env.model.counters[CNT_RXA_FRAME] == 9,
          $sformatf("rx_discard_words: model expects %0d frames and %0d overflows on port A",
                    env.model.counters[CNT_RXA_FRAME], env.model.counters[CNT_RXA_OVERFLOW]));
    env.check_counters("duplicate behind passed frames of its port");
    env.hrx.frames_before_stall = -1;
    env.hrx.stalled = 0;
    env.drain(20_000, "buffered frames");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
  endtask

  // SKIPS WAITING TO GIVE WORDS BACK
  // Port A's copy of stream 7 sequence 0, one word, heads a stalled host
  // receive, and twelve more copies of it follow on port A and are
  // discarded. Buffer A has read the passed frame, which then waits to give
  // its words back. The copies are skipped until RETURN_WAIT_FRAMES frames
  // wait, the passed one included, and the rest stay in the frame count.
  // Port A then takes plain frames of one word up to the frame limit and
  // drops the rest.
  task rx_discard_wait();
    int copies = 12;
    int plain = RX_BUFFER_FRAMES;
    int held = 1 + copies - (RETURN_WAIT_FRAMES - 1);
    env.sid_write(7, station(7), 0, 1, 0, 1);
    env.stream_config(7, env.cfg0_value(1, .history(32)));
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_EXACT;
    env.hrx.stalled = 1;
    env.cycles(4);

    for (int i = 0; i <= copies; i++)
      env.rx_send(PORT_A, frame_to(24, station(7), -1, 0, i == 0 ? "stream 7, head of host receive" :
                                                              "stream 7 duplicate, one word"));
    for (int i = 0; i < plain; i++) env.rx_send(PORT_A, any_frame(24, "plain, one word"));
    env.drain_stimulus();
    env.cycles(200);
    env.model.catch_up();
    check(env.scoreboard.matched[OUT_HOST] == 0, "rx_discard_wait: host receive delivered while stalled");
    check(env.model.counters[CNT_RXA_FRAME] == 1 + copies + RX_BUFFER_FRAMES - held &&
          env.model.counters[CNT_RXA_OVERFLOW] == plain - (RX_BUFFER_FRAMES - held),
          $sformatf("rx_discard_wait: model expects %0d frames and %0d overflows on port A",
                    env.model.counters[CNT_RXA_FRAME], env.model.counters[CNT_RXA_OVERFLOW]));
    env.check_counters("skips waiting behind a stalled passed frame");
    env.hrx.stalled = 0;
    env.drain(20_000, "buffered frames");
    env.model.overflow_mode = jmm_frer_model::OVERFLOW_NONE;
  endtask

  // COMMIT WINDOW
  // Entry 9 moves between stations 61 and 60 while frames to station 60
  // arrive. A frame whose octet 15 (or last beat) is in before the
  // SID_COMMIT access uses the old entry, one whose octet 15 is more than
  // COMMIT_SEEN_CYCLES after the access uses the new one. Frames of the new
  // entry are stale, as its record is not written again, and frames with no
  // entry pass. On host transmit a frame of the entry is tagged for both
  // ports, and one with no entry goes to port A alone.
  task sid_commit_window();
    int lengths[] = '{64, MIN_LENGTH, MIN_LENGTH + 1, 200};
    env.sid_write(9, station(61), 1, 1, 0, 1, 2'b11);
    env.stream_config(9, env.cfg0_value(0));
    foreach (lengths[round]) begin
      bit [47:0] address = round % 2 ? station(61) : station(60);
      int old_port = round % 2;
      longint setup = cycle_now() + 80;
      jmm_frer_frame f;
      bit [31:0] ctrl = 0;
      ctrl[SID_VALID_BIT] = 1;
      ctrl[SID_TRANSMIT_BIT] = 1;
      ctrl[SID_RECEIVE_BIT] = 1;
      ctrl[SID_UNTAGGED_BIT] = 1;
      ctrl[SID_MASK_LSB+:2] = 2'b11;
      env.write(REG_SID_ADDR_LO, address[31:0]);
      env.write(REG_SID_ADDR_HI, {16'h0, address[47:32]});
      env.write(REG_SID_CTRL, ctrl);

      f = frame_to(lengths[round], station(60), -1, round, "octet 15 just before the commit");
      f.start_cycle = setup - 2;
      env.rx_send(old_port, f);
      f = frame_to(lengths[round], station(60), -1, round, "octet 15 just after the window");
      f.start_cycle = setup + COMMIT_SEEN_CYCLES + 1;
      env.rx_send(1 - old_port, f);
      f = frame_to(lengths[round], station(60), -1, -1, "host, octet 15 before the commit");
      f.mask = 2'b01;
      f.start_cycle = setup - 6;
      env.host_send(f);
      f = frame_to(lengths[round], station(60), -1, -1, "host, octet 15 after the window");
      f.mask = 2'b01;
      f.start_cycle = setup + COMMIT_SEEN_CYCLES + 1;
      env.host_send(f);

      while (cycle_now() < setup - 1) env.cycles(1);
      env.write(REG_SID_COMMIT, 9);
      check(env.apb.start_cycle == setup, $sformatf(
            "sid_commit_window: commit started at cycle %0d, planned %0d", env.apb.start_cycle,
            setup));
      env.drain(10_000, $sformatf("frames around commit %0d", round));
    end
    env.sid_check(9);
    env.gen_check(9);
  endtask

  // TPID WINDOW
  // TPID changes between 0x8100 and 0x88A8 while frames carrying a VLAN tag
  // of VID 100 with either value, and an R-TAG behind it, arrive. A frame
  // whose last beat is in before the TPID access is parsed with the old
  // value, one whose first beat comes more than TPID_SEEN_CYCLES after the
  // access with the new one. Entry 11 is a VLAN entry of VID 100 whose
  // frames pass stripped on receive and are tagged at octet 16 for both
  // ports on host transmit. Other frames pass unchanged, or go to port A
  // alone on host transmit.
  task sid_tpid_window();
    bit [15:0] values[] = '{16'h88A8, TPID_RESET, 16'h88A8, TPID_RESET};
    int lengths[] = '{64, 120, 64, 30};
    env.sid_write(11, station(70), 1, 1, 0, 0, 2'b11, 100);
    env.stream_config(11, env.cfg0_value(0, .strip(1)));
    foreach (values[round]) begin
      bit [15:0] old_value = env.model.tpid;
      bit [15:0] new_value = values[round];
      int n = lengths[round];
      int beats = (n + 7) / 8;
      longint setup = cycle_now() + 80;
      jmm_frer_frame f;

      for (int p = 0; p < 2; p++) begin
        f = jmm_frer_frame::build(n, station(70), PEER_ADDRESS, 100, round, p ? old_value : new_value);
        f.what = "last beat just before the TPID write";
        f.start_cycle = setup - beats;
        env.rx_send(p, f);
        f = jmm_frer_frame::build(n, station(70), PEER_ADDRESS, 100, round, p ? new_value : old_value);
        f.what = "first beat just after the window";
        f.start_cycle = setup + 1 + TPID_SEEN_CYCLES + 1;
        env.rx_send(p, f);
      end
      f = jmm_frer_frame::build(n, station(70), HOST_ADDRESS, 100, -1, new_value);
      f.what = "host, last beat before the TPID write";
      f.mask = 2'b01;
      f.start_cycle = setup - beats - 6;
      env.host_send(f);
      f = jmm_frer_frame::build(n, station(70), HOST_ADDRESS, 100, -1, new_value);
      f.what = "host, first beat after the window";
      f.mask = 2'b01;
      f.start_cycle = setup + 1 + TPID_SEEN_CYCLES + 1;
      env.host_send(f);

      while (cycle_now() < setup - 1) env.cycles(1);
      env.write(REG_TPID, {16'h0, new_value});
      check(env.apb.start_cycle == setup, $sformatf(
            "sid_tpid_window: TPID write started at cycle %0d, planned %0d", env.apb.start_cycle,
            setup));
      env.drain(10_000, $sformatf("frames around TPID write %0d", round));
    end
    env.check_read(REG_TPID);
    env.gen_check(11);
  endtask

  // GENERATOR RESET WINDOW
  // A frame whose octet 15 (or last beat) was taken GEN_RESET_NEAR_CYCLES + 1
  // cycles before the GEN_RESET access phase keeps its number, and a frame
  // whose first beat is taken in the cycle after the access takes 0.
  task htx_gen_reset_window();
    int lengths[] = '{200, MIN_LENGTH + 1, MIN_LENGTH, 64};
    env.sid_write(4, station(4), 1, 0, 0, 1, 2'b11);
    for (int i = 0; i < 5; i++) env.host_send(frame_to(64, station(4), -1, -1, "numbers 0 to 4"));
    env.drain(5_000, "frames before the window");
    foreach (lengths[round]) begin
      jmm_frer_frame kept = frame_to(lengths[round], station(4), -1, -1, "keeps its number");
      jmm_frer_frame zero = frame_to(64 + round, station(4), -1, -1, "takes 0");
      longint setup;
      env.host_send(kept);
      while (kept.id_cycle < 0) env.cycles(1);
      setup = kept.id_cycle + GEN_RESET_NEAR_CYCLES;
      zero.start_cycle = setup + 2;
      env.host_send(zero);
      while (cycle_now() < setup - 1) env.cycles(1);
      env.gen_reset(4);
      check(env.apb.start_cycle == setup, $sformatf(
            "htx_gen_reset_window: GEN_RESET started at cycle %0d, planned %0d",
            env.apb.start_cycle, setup));
      env.drain(5_000, $sformatf("generator reset %0d", round));
      check(zero.first_cycle == setup + 2 || lengths[round] > 16, $sformatf(
            "htx_gen_reset_window: the frame after the reset started at cycle %0d, planned %0d",
            zero.first_cycle, setup + 2));
      env.gen_check(4);
    end
  endtask

  // HOST TRANSMIT UNDER RECEIVE LOAD
  // Both receive ports carry stream 6 at line rate, the same frames on each,
  // so identification serves both ports all the time. Host transmit still
  // takes one beat a cycle, with one cycle per tagged frame allowed.
  task htx_receive_load();
    jmm_frer_frame sent[$];
    bit is_tagged[$];
    env.watchdog_limit = 1_000_000;
    env.sid_write(1, station(1), 1, 0, 0, 1, 2'b11);
    env.sid_write(6, station(6), 0, 1, 0, 1);
    env.stream_config(6, env.cfg0_value(1, .history(16)));
    for (int seq = 0; seq < 3000; seq++) begin
      int n = $urandom_range(24, 18);
      jmm_frer_frame a = frame_to(n, station(6), -1, seq & 16'hFFFF, "stream 6");
      env.rx_send(PORT_A, a);
      env.rx_send(PORT_B, a.copy());
    end
    env.cycles(200);
    for (int i = 0; i < 600; i++) begin
      int n = $urandom_range(4, 0) == 0 ? $urandom_range(40, MIN_LENGTH) : $urandom_range(400, MIN_LENGTH);
      jmm_frer_frame f = i % 2 ? frame_to(n, station(1), -1, -1, "stream 1") : any_frame(n, "no stream");
      feed_host(f);
      sent.push_back(f);
      is_tagged.push_back(i % 2);
    end
    while (!env.host.idle()) env.cycles(10);
    check(!env.rx[0].idle() && !env.rx[1].idle(),
          "htx_receive_load: the receive traffic ended before the host frames");
    env.drain(100_000, "host frames under receive load");
    check_host_stalls(sent, is_tagged, "host transmit under receive load");
    env.gen_check(1);
  endtask

  // IND_CMD SPACING
  // The tighter wait-state bound counts from the completion of the previous
  // IND_CMD access. Reads of stream 5 come first more than 32 cycles after
  // the previous completion, then in pairs: one right behind the previous
  // write, whose operation waits for the spacing of Software operation, and
  // one whose setup is exactly 32 cycles after that one completed. Stream 6
  // runs at line rate on both ports throughout.
  task apb_ind_cmd_spacing();
    bit [31:0] value;
    int spaced_before;
    env.sid_write(5, station(5), 0, 1, 0, 1);
    env.sid_write(6, station(6), 0, 1, 0, 1);
    env.stream_config(5, env.cfg0_value(1, .history(8)));
    env.stream_config(6, env.cfg0_value(1, .history(8)));
    for (int seq = 0; seq < 1200; seq++) begin
      jmm_frer_frame a = frame_to($urandom_range(200, 60), station(6), -1, seq, "stream 6");
      env.rx_send(PORT_A, a);
      env.rx_send(PORT_B, a.copy());
    end
    env.cycles(100);
    spaced_before = env.apb.spaced_writes;

    // Well apart
    for (int i = 0; i < 8; i++) begin
      env.cycles(IND_CMD_SPACING);
      env.ind_read(5, SEL_ST0, value);
      check(env.apb.ind_gap > IND_CMD_SPACING,
            $sformatf("apb_ind_cmd_spacing: read %0d only %0d cycles after the previous completion",
                      i, env.apb.ind_gap));
    end

    // Right behind, then exactly the spacing
    for (int i = 0; i < 8; i++) begin
      env.ind_read(5, SEL_COUNTER + i, value);
      env.apb.ind_spacing = IND_CMD_SPACING;
      env.ind_read(5, SEL_COUNTER + 8 + i, value);
      env.apb.ind_spacing = 0;
      check(env.apb.ind_gap == IND_CMD_SPACING,
            $sformatf("apb_ind_cmd_spacing: spaced read %0d set up %0d cycles after the previous completion",
                      i, env.apb.ind_gap));
    end
    check(env.apb.spaced_writes - spaced_before == 16,
          $sformatf("apb_ind_cmd_spacing: %0d writes held to the tighter bound, 16 planned",
                    env.apb.spaced_writes - spaced_before));
    check(!env.rx[0].idle() && !env.rx[1].idle(),
          "apb_ind_cmd_spacing: the receive traffic ended before the accesses");
    env.drain(100_000, "stream 6");
  endtask

  // REGISTERS
  // Reset values, read and write of every register, read-only and write-only
  // behaviour, unmapped addresses, commits with the version wrap, counters
  // cleared by a write, and reset values again after a second reset.
  bit [11:0] all_registers[] = '{
      REG_ID,
      REG_STATUS,
      REG_TPID,
      REG_LERR_LO,
      REG_LERR_HI,
      REG_LERR_MASK_LO,
      REG_LERR_MASK_HI,
      REG_SID_ADDR_LO,
      REG_SID_ADDR_HI,
      REG_SID_CTRL,
      REG_SID_COMMIT,
      REG_SID_RD_INDEX,
      REG_SID_RD_ADDR_LO,
      REG_SID_RD_ADDR_HI,
      REG_SID_RD_CTRL,
      REG_GEN_INDEX,
      REG_GEN_SEQ,
      REG_GEN_RESET,
      REG_IND_HANDLE,
      REG_IND_SELECT,
      REG_IND_DATA,
      REG_IND_CMD
  };
  bit [11:0] read_write[] = '{
      REG_TPID,
      REG_LERR_MASK_LO,
      REG_LERR_MASK_HI,
      REG_SID_ADDR_LO,
      REG_SID_ADDR_HI,
      REG_SID_CTRL,
      REG_SID_RD_INDEX,
      REG_GEN_INDEX,
      REG_IND_HANDLE,
      REG_IND_SELECT,
      REG_IND_DATA
  };
  bit [11:0] read_only[] = '{
      REG_ID,
      REG_STATUS,
      REG_SID_RD_ADDR_LO,
      REG_SID_RD_ADDR_HI,
      REG_SID_RD_CTRL,
      REG_GEN_SEQ
  };
  bit [11:0] unmapped[] = '{
      12'h00C,
      12'h020,
      12'h03C,
      12'h06C,
      12'h070,
      12'h090,
      12'h0FC,
      12'h16C,
      12'h170,
      12'h200,
      12'h800,
      12'hFFC
  };

  task check_all_registers(string what);
    foreach (all_registers[i]) env.check_read(all_registers[i], what);
    for (int k = 0; k < GLOBAL_COUNTERS; k++) env.check_read(REG_COUNTER_BASE + 4 * k, what);
    foreach (unmapped[i]) env.check_read(unmapped[i], what);
  endtask

  task registers();
    bit [31:0] value;
    check_all_registers("reset value");
    for (int pass = 0; pass < 3; pass++) begin
      foreach (read_write[i]) begin
        env.write(read_write[i], pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : $urandom);
        env.check_read(read_write[i], "written");
      end
      foreach (read_only[i]) begin
        env.write(read_only[i], $urandom);
        env.check_read(read_only[i], "read only, written");
      end
      foreach (unmapped[i]) begin
        env.write(unmapped[i], $urandom);
        env.check_read(unmapped[i], "unmapped, written");
      end
    end
    env.set_tpid(TPID_RESET);

    // Commits, read-back and the version wrap
    for (int i = 0; i < 6; i++) begin
      int index = i < 5 ? 17 : 40;
      env.write(REG_SID_ADDR_LO, $urandom);
      env.write(REG_SID_ADDR_HI, $urandom);
      env.write(REG_SID_CTRL, $urandom & ~(32'h1 << SID_VALID_BIT));
      env.write(REG_SID_COMMIT, {$urandom, 6'h0} | index);
      env.check_read(REG_SID_COMMIT, "last committed index");
      env.sid_check(index);
    end
    env.sid_check(0);

    // Write-only registers and an indirect read
    env.write(REG_GEN_RESET, 12);
    env.check_read(REG_GEN_RESET, "write only");
    env.ind_read(9, SEL_ST0, value);
    env.check_read(REG_IND_CMD, "write only");
    env.write(REG_LERR_LO, 32'hFFFF_FFFF);
    env.write(REG_LERR_HI, 32'hFFFF_FFFF);
    env.check_read(REG_LERR_LO, "write one to clear with nothing set");
    env.check_read(REG_LERR_HI, "write one to clear with nothing set");

    // Every select of one stream after configuration writes, with the
    // IND_CMD writes far enough apart for the tighter wait-state bound
    env.apb.ind_spacing = IND_CMD_SPACING;
    env.ind_write(9, SEL_CFG1, $urandom);
    env.ind_write(9, SEL_CFG2, $urandom);
    env.ind_write(9, SEL_CFG0, $urandom & ~32'h1);
    for (int sel = 0; sel < 32; sel++) env.ind_read(9, sel, value);
    check(env.apb.max_wait_seen <= APB_WAIT_BOUND, "registers: wait states over the bound");
    env.apb.ind_spacing = 0;

    // Counters count, and a write clears each.
    env.set_port_up(2'b01);
    env.check_read(REG_STATUS, "port B down");
    env.set_port_up(2'b11);
    for (int i = 0; i < 4; i++) begin
      jmm_frer_frame f = any_frame(100);
      f.mask = i;
      env.host_send(f);
      env.host_send(any_frame(5, "short"));
      env.host_send(any_frame(2020, "long"));
      f = any_frame(80, "mismatch");
      f.tuser_length = 120;
      env.host_send(f);
      env.rx_send(i % 2, any_frame(100));
      f = any_frame(100, "bad");
      f.bad = 1;
      env.rx_send(i % 2, f);
      env.rx_send(i % 2, any_frame(3, "runt"));
      env.rx_send(i % 2, any_frame(2100, "long"));
    end
    env.drain(20_000, "counted traffic");
    env.check_counters("before the clear");
    for (int k = 0; k < GLOBAL_COUNTERS; k++) env.write(REG_COUNTER_BASE + 4 * k, $urandom);
    env.check_counters("after the clear");

    // A second reset returns every register to its reset value.
    env.write(REG_TPID, 16'h1234);
    env.write(REG_LERR_MASK_LO, 32'hA5A5_A5A5);
    env.write(REG_SID_RD_INDEX, 17);
    env.reset_block();
    check_all_registers("after a second reset");
    env.sid_check(17);
  endtask
endclass
