class jmm_wait_checker;
  jmm_tx_cfg cfg;

  // last express-client frame ended on the wire or dropped
  jmm_frame previous;
  longint previous_end_cycle = -1;  // its /T/ word
  bit previous_cut_short;  // ended with /E/ or dropped at link down
  bit after_error_end;  // the packet before this one on the wire ended with /E/
  longint waits[$];  // cycles
  int frame_ids[$];
  longint max_wait[4];  // per addFragSize
  int samples[4];
  int checked[4];  // waits held against the bound
  int violations;

  function new(jmm_tx_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    previous = null;
    previous_end_cycle = -1;
  endfunction

  function void dropped(jmm_frame f);
    previous = f;
    previous_cut_short = 1;
  endfunction

  // Instant (b): the cycle after the previous express /T/ word, or after
  // the previous frame's tlast beat when it ended with /E/ or was dropped,
  // since the client drains it first.
  function longint queue_instant();
    if (previous == null) return -1;
    if (previous_cut_short) return previous.last_cycle + 1;
    return previous_end_cycle + 1;
  endfunction

  // Longest preemptable stretch that cannot be cut: header, F + 59 data
  // octets, CRC and a gap of 15, with F the minimum fragment
  static function int wire_bound_octets(int add_frag_size);
    return jmm_model_tx::min_fragment(add_frag_size) + 86;
  endfunction

  // Worst case of the design from the Express wait section: the start
  // decision 5 cycles ahead of a lane 0 /S/, then the stretch in whole
  // cycles. A lane 4 start is decided one cycle later and ends one later.
  static function int bound_cycles(int add_frag_size);
    return jmm_model_tx::start_lead_cycles + wire_bound_octets(add_frag_size) / 8;
  endfunction

  // Target of the requirements, the wire bound in cycles plus 12
  static function int target_cycles(int add_frag_size);
    return (wire_bound_octets(add_frag_size) + 7) / 8 + 12;
  endfunction

  // Called for every express mPacket once its frame is known. The wait
  // runs from the later of instants (a) and (b). Instant (a) begins the last
  // unbroken run in which the frame is eligible and its class is mapped to
  // the express client. Gates stay open and no fit check refuses in this
  // environment, so that run begins at the head, or in the cycle before a
  // CLASS_EXPRESS write that maps the class to express takes effect.
  function string record(jmm_frame f, jmm_mpacket p);
    longint from_cycle = f.head_cycle;
    longint after_previous = queue_instant();
    longint wait_cycles;
    int     afs = cfg.add_frag_size;
    string  text = "";
    bit     no_tlast = previous != null && previous_cut_short && previous.last_cycle < 0;
    if (cfg.class_express_from - 1 > from_cycle && cfg.class_express_from <= f.accept_cycle &&
        !cfg.class_express_before[f.cls] && cfg.class_express[f.cls])
      from_cycle = cfg.class_express_from - 1;
    if (after_previous > from_cycle) from_cycle = after_previous;
    wait_cycles = p.start_cycle - from_cycle;
    previous = f;
    previous_end_cycle = p.end_cycle;
    previous_cut_short = p.error_end;

    waits.push_back(wait_cycles);
    frame_ids.push_back(f.id);
    samples[afs]++;
    if (wait_cycles > max_wait[afs]) max_wait[afs] = wait_cycles;
    if (cfg.check_wait_bound) checked[afs]++;

    // An abort is not planned ahead, so a start after an /E/ ending may come
    // one cycle later.
    if (cfg.check_wait_bound && wait_cycles > bound_cycles(afs) + after_error_end) begin
      violations++;
      text = $sformatf(
          "express wait %0d cycles of frame %0d over the bound of %0d (addFragSize %0d)",
          wait_cycles,
          f.id,
          bound_cycles(
              afs
          ) + after_error_end,
          afs
      );
    end

    // A frame cut short gives instant (b) by its own tlast beat alone, never
    // by the /T/ of the frame before it.
    if (no_tlast && text == "")
      text = $sformatf("express frame %0d follows a frame cut short whose tlast beat was not seen",
                       f.id);
    return text;
  endfunction

  function void report();
    for (int afs = 0; afs < 4; afs++) begin
      if (samples[afs] > 0)
        $display(
            "EXPRESS_WAIT afs %0d max %0d bound %0d target %0d frames %0d checked %0d",
            afs,
            max_wait[afs],
            bound_cycles(
                afs
            ),
            target_cycles(
                afs
            ),
            samples[afs],
            checked[afs]
        );
    end
  endfunction
endclass
