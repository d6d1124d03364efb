class jmm_scoreboard;
  jmm_tx_cfg cfg;
  jmm_model_tx model;
  jmm_coverage coverage;
  jmm_wait_checker wait_checker;

  int errors;
  string first_error;
  int max_errors_shown = 20;

  // paused preemptable frame
  jmm_expect open_frame;
  int open_sent;
  int open_fragment;
  int open_number;
  bit cut_needs_express;
  int continuations;

  // deficit idle count and frame count
  int deficit;
  int frame_count;
  int link_changes_seen;
  longint previous_end_octet = -1;
  bit previous_error_end;  // the packet before ended with /E/
  int gap_checks;
  bit strict_skip;  // the next start may follow an idle link
  int long_gaps;

  // results per client, [1] express
  int matched[2];
  int error_endings[2];
  int drops[2];
  jmm_frame wire_order[2][$];
  jmm_frame wire_sequence[$];
  jmm_mpacket packets[$];
  int packet_deficits[$];  // DIC after the /T/ before each kept packet
  bit keep_packets;

  // ordered sets
  int local_fault_sets;
  int remote_fault_sets;
  longint last_set_cycle = -1;

  // verify and respond mPackets
  jmm_mpacket verify_packets[$];
  jmm_mpacket respond_packets[$];

  // cut rule, every word of an mPacket-mode frame
  int kcut_words;  // words where a cut was allowed
  int kcut_cuts;  // cuts seen and held against the rule
  int model_cuts;  // cuts the rule asked for
  int missed_cuts;
  int unexpected_cuts;
  int start_order_margin = 16;
  int final_end_lane_seen[8];
  int express_while_paused;
  int continuation_lane_seen[8];
  int open_link_changes;  // link changes seen when the frame paused
  int paused_drops;
  jmm_mpacket::kind_e previous_kind;

  // end to end, [1] express stream
  jmm_expect rx_expected[2][$];
  int delivered[2];
  int delivered_bad[2];

  bit [31:0] verify_mcrc;  // from zlib, held against the figure of the specification

  function new(jmm_tx_cfg cfg, jmm_model_tx model);
    byte unsigned zeros[] = new[jmm_model_tx::verify_octets];
    this.cfg = cfg;
    this.model = model;
    coverage = new();
    wait_checker = new(cfg);
    foreach (zeros[i]) zeros[i] = 8'h00;
    verify_mcrc = jmm_model_tx::mcrc_prefix(zeros, zeros.size());
  endfunction

  // The constant mCRC of verify and respond mPackets, computed here, must be
  // the value the specification gives.
  function void check_constants();
    if (verify_mcrc !== jmm_model_tx::verify_mcrc)
      fail($sformatf(
           "mCRC of %0d zero octets is %08h by zlib, the specification gives %08h",
           jmm_model_tx::verify_octets,
           verify_mcrc,
           jmm_model_tx::verify_mcrc
           ));
  endfunction

  function void fail(string text);
    if (errors == 0) jmm_report::first_failure(text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors <= max_errors_shown) $error("%s", text);
  endfunction

  function void restart();
    model.restart();
    rx_expected[0].delete();
    rx_expected[1].delete();
    deficit = 0;
    frame_count = 0;
    open_frame = null;
    cut_needs_express = 0;
    previous_end_octet = -1;
    wait_checker.restart();
  endfunction

  // GAP AND DEFICIT IDLE COUNT
  // The gap runs from the /T/ to the /S/. The count moves at every /T/. A
  // start later than the earliest position is an idle link and is in lane 0.
  function void check_gap(jmm_mpacket p);
    longint earliest;
    int rest;
    if (previous_end_octet < 0) return;

    rest = int'((previous_end_octet + WIRE_IPG_AVG_OCTETS) % 4);
    if (rest == 0) begin
      earliest = previous_end_octet + WIRE_IPG_AVG_OCTETS;
    end else if (deficit + rest <= 3) begin
      earliest = previous_end_octet + WIRE_IPG_AVG_OCTETS - rest;
      deficit += rest;
    end else begin
      earliest = previous_end_octet + WIRE_IPG_AVG_OCTETS + 4 - rest;
      deficit -= 4 - rest;
    end
    coverage.sample_gap(deficit);

    gap_checks++;
    if (p.start_octet < earliest) begin
      fail($sformatf(
           "/S/ at octet %0d, gap %0d, earlier than %0d by the deficit idle rule",
           p.start_octet,
           p.gap_before,
           earliest
           ));
    end else if (p.start_octet > earliest) begin
      long_gaps++;
      if ($test$plusargs("DEBUG"))
        $display(
            "%0d late start of %s by %0d octets after %s",
            p.start_cycle,
            p.kind.name(),
            p.start_octet - earliest,
            previous_kind.name()
        );
      if (p.start_lane != 0)
        fail($sformatf(
             "/S/ at octet %0d after an idle link is in lane %0d", p.start_octet, p.start_lane));
      if (cfg.strict_back_to_back && !strict_skip)
        fail($sformatf("/S/ at octet %0d at full load, the rule allows %0d", p.start_octet, earliest
             ));
    end
  endfunction

  // WIRE PACKETS
  // Result of a comparison: no match, the whole frame, or its first mPacket
  // cut legally with the mCRC.
  typedef enum {
    MATCH_NONE,
    MATCH_WHOLE,
    MATCH_FIRST
  } match_e;

  function match_e packet_matches(jmm_expect e, jmm_mpacket p, bit assume_up);
    bit link_down = e.link_down;
    if (assume_up) e.link_down = 0;
    e.resolve();
    e.link_down = link_down;

    if (e.mode_either) begin
      if (p.kind != jmm_mpacket::KIND_START && p.smd != WIRE_SMD_E) return MATCH_NONE;
    end else if (e.mpacket_mode ? p.kind != jmm_mpacket::KIND_START : p.smd != WIRE_SMD_E)
      return MATCH_NONE;
    case (e.ending)
      jmm_expect::END_GOOD: begin
        if (p.error_end) return MATCH_NONE;
        if (p.body.size() > e.data.size()) return MATCH_NONE;
        foreach (p.body[i]) if (p.body[i] != e.data[i]) return MATCH_NONE;
        if (p.body.size() == e.data.size()) return p.crc_field == e.fcs ? MATCH_WHOLE : MATCH_NONE;
        return p.kind == jmm_mpacket::KIND_START && legal_cut(e, 0, p) ? MATCH_FIRST : MATCH_NONE;
      end
      jmm_expect::END_ERROR: begin
        if (!p.error_end || p.raw.size() != 7 + e.prefix) return MATCH_NONE;
        for (int i = 0; i < e.prefix; i++) if (p.raw[7+i] != e.frame.data[i]) return MATCH_NONE;
        return MATCH_WHOLE;
      end
      default: return MATCH_NONE;
    endcase
  endfunction

  // A non-final mPacket holds whole words, at least the minimum fragment,
  // leaves at least 60 octets and ends with the mCRC of the data so far.
  function bit legal_cut(jmm_expect e, int sent_before, jmm_mpacket p);
    int sent = sent_before + p.body.size();
    return !p.error_end && p.body.size() % 8 == 0 &&
        jmm_model_tx::cut_allowed(p.body.size(), e.data.size() - sent, e.add_frag_size) &&
        p.crc_field == jmm_model_tx::mcrc_prefix(e.data, sent);
  endfunction

  // Index of the expected frame that matches, skipping only frames that may
  // have been dropped, or -1.
  function int find_match(int client, jmm_mpacket p);
    for (int i = 0; i < model.expected[client].size(); i++) begin
      jmm_expect e = model.expected[client][i];
      bit sendable = !e.link_down || e.drop_allowed;
      if (e.client_either) e.set_client(client);
      if (sendable && packet_matches(e, p, 1) != MATCH_NONE) return i;
      if (!e.link_down && !e.drop_allowed && !e.client_either) return -1;
    end
    return -1;
  endfunction

  // A frame that either client may have taken leaves the queue of the one
  // that did not.
  function void settle_client(jmm_expect e, int client);
    for (int i = model.expected[!client].size() - 1; i >= 0; i--)
    if (model.expected[!client][i] == e) model.expected[!client].delete(i);
    e.client_either = 0;
    e.set_client(client);
  endfunction

  function void retire_drops(int client, int count);
    repeat (count) begin
      jmm_expect e = model.expected[client].pop_front();
      if (e.client_either) begin
        e.client_either = 0;
        e.set_client(!client);
        continue;
      end
      model.count(client ? JMM_TXEV_EXP_DROP : JMM_TXEV_PRE_DROP);
      drops[client]++;
      if (client) wait_checker.dropped(e.frame);
    end
  endfunction

  function void wire_packet(jmm_mpacket p);
    int client = -1;
    int index = -1;
    jmm_expect e;
    string text;

    if (keep_packets) packets.push_back(p);
    if ($test$plusargs("DEBUG")) $display("%0d wire %s", p.start_cycle, p.describe());
    if (!p.header_ok) fail($sformatf("bad header: %s", p.describe()));
    check_gap(p);
    if (keep_packets) packet_deficits.push_back(deficit);
    previous_kind = p.kind;
    wait_checker.after_error_end = previous_error_end;
    previous_error_end = p.error_end;
    strict_skip = 0;
    previous_end_octet = p.end_octet;

    // a cut is made only for a waiting express frame, or for hold
    if (cut_needs_express && p.kind != jmm_mpacket::KIND_EXPRESS && !cfg.hold_possible)
      fail($sformatf("%s follows a cut, not an express frame", p.describe()));
    cut_needs_express = 0;
    if (p.kind != jmm_mpacket::KIND_EXPRESS) check_start_order(p);

    if (p.kind == jmm_mpacket::KIND_VERIFY || p.kind == jmm_mpacket::KIND_RESPOND) begin
      verify_mpacket(p);
      return;
    end
    if (p.kind == jmm_mpacket::KIND_CONTINUATION) begin
      continuation(p);
      return;
    end
    if (p.kind == jmm_mpacket::KIND_START && open_frame != null) begin
      if (model.link_changes != open_link_changes) paused_dropped();
      else fail($sformatf("%s while frame %0d is paused", p.describe(), open_frame.frame.id));
    end

    case (p.kind)
      jmm_mpacket::KIND_EXPRESS, jmm_mpacket::KIND_START: begin
        index = find_match(1, p);
        if (index >= 0) client = 1;
        else begin
          index = find_match(0, p);
          if (index >= 0) client = 0;
        end
      end
      default: begin
        fail($sformatf("unexpected %s", p.describe()));
        return;
      end
    endcase

    if (client < 0) begin
      string heads = "";
      for (int c = 1; c >= 0; c--)
      heads = {
        heads,
        $sformatf(
            "\n  %s head: %s",
            c ? "express" : "preemptable",
            model.expected[c].size() ? model.expected[c][0].describe() : "none"
        )
      };
      fail($sformatf(
           "%s matches no expected frame (body %0d, crc %08h)%s",
           p.describe(),
           p.body.size(),
           p.crc_field,
           heads
           ));
      return;
    end

    retire_drops(client, index);
    e = model.expected[client].pop_front();
    if (e.client_either) settle_client(e, client);
    e.link_down = 0;
    if (e.mode_either) e.mpacket_mode = p.kind == jmm_mpacket::KIND_START;
    matched[client]++;
    e.frame.mpackets  = 1;
    e.frame.end_cycle = p.end_cycle;
    e.frame.fragment_sizes.push_back(p.body.size());
    e.frame.wire_start_lane = p.start_lane;
    if (e.mpacket_mode && e.ending == jmm_expect::END_GOOD)
      cut_timing(e, p, 0, packet_matches(e, p, 0) == MATCH_FIRST);
    if (packet_matches(e, p, 0) == MATCH_FIRST) begin
      open_frame = e;
      open_sent = p.body.size();
      open_fragment = 0;
      open_number = p.smd_number;
      open_link_changes = model.link_changes;
      cut_needs_express = 1;
      model.count(JMM_TXEV_FRAG);
    end else begin
      model.count(e.error_kind);
      e.frame.finished = 1;
    end
    if (p.kind == jmm_mpacket::KIND_START) check_frame_count(p);
    wire_order[client].push_back(e.frame);
    wire_sequence.push_back(e.frame);
    e.frame.wire_start_cycle = p.start_cycle;
    if (e.ending == jmm_expect::END_ERROR) error_endings[client]++;
    coverage.sample_frame(e.frame, p);
    coverage.track(e, p);

    if (p.kind == jmm_mpacket::KIND_EXPRESS && open_frame != null) express_while_paused++;
    if (p.kind == jmm_mpacket::KIND_EXPRESS && client == 1) begin
      text = wait_checker.record(e.frame, p);
      if (text != "") fail(text);
    end

    if (cfg.loopback) rx_expected[p.kind==jmm_mpacket::KIND_EXPRESS].push_back(e);
  endfunction

  // CONTINUATIONS
  function void continuation(jmm_mpacket p);
    jmm_expect e = open_frame;
    int sent;
    if (e == null) begin
      fail($sformatf("%s with no paused frame", p.describe()));
      return;
    end
    continuations++;
    continuation_lane_seen[p.start_lane]++;
    e.frame.mpackets++;
    e.frame.end_cycle = p.end_cycle;
    e.frame.fragment_counts.push_back(p.frag_count);
    e.frame.fragment_sizes.push_back(p.body.size());
    if (p.smd_number != open_number || p.frag_count != open_fragment % 4)
      fail($sformatf(
           "%s of frame %0d, expected SMD-C%0d and fragment count %0d",
           p.describe(),
           e.frame.id,
           open_number,
           open_fragment % 4
           ));

    sent = open_sent + p.body.size();
    if (sent > e.data.size()) begin
      fail($sformatf("%s runs past the end of frame %0d", p.describe(), e.frame.id));
      open_frame = null;
      return;
    end
    for (int i = 0; i < p.body.size(); i++) begin
      if (p.body[i] != e.data[open_sent+i]) begin
        fail($sformatf(
             "%s octet %0d is %02h, frame %0d has %02h",
             p.describe(),
             i,
             p.body[i],
             e.frame.id,
             e.data[open_sent+i]
             ));
        open_frame = null;
        return;
      end
    end

    if (e.ending == jmm_expect::END_GOOD) cut_timing(e, p, open_sent, sent != e.data.size());
    if (sent == e.data.size()) begin
      final_end_lane_seen[p.end_lane()]++;
      if (p.error_end || p.crc_field != e.fcs)
        fail($sformatf(
             "final %s of frame %0d ends with %08h, FCS %08h",
             p.describe(),
             e.frame.id,
             p.crc_field,
             e.fcs
             ));
      model.count(e.error_kind);
      e.frame.finished = 1;
      open_frame = null;
    end else if (legal_cut(e, open_sent, p)) begin
      open_sent = sent;
      open_fragment++;
      cut_needs_express = 1;
      model.count(JMM_TXEV_FRAG);
    end else begin
      fail($sformatf(
           "%s of frame %0d is an illegal cut after %0d octets (crc %08h)",
           p.describe(),
           e.frame.id,
           sent,
           p.crc_field
           ));
      open_frame = null;
    end
  endfunction

  // A frame paused when the link went down is dropped where it would
  // resume, and the partner closes it bad with the data sent so far.
  function void paused_dropped();
    open_frame.delivered_prefix = open_sent;
    open_frame.frame.finished   = 1;
    model.count(JMM_TXEV_PRE_DROP);
    drops[0]++;
    paused_drops++;
    open_frame = null;
  endfunction

  // VERIFY AND RESPOND
  // Sixty zero octets and the constant mCRC, only at a frame boundary.
  function void verify_mpacket(jmm_mpacket p);
    bit zeros = p.body.size() == jmm_model_tx::verify_octets;
    foreach (p.body[i]) if (p.body[i] != 8'h00) zeros = 0;
    if (!zeros || p.error_end || p.crc_field !== verify_mcrc)
      fail($sformatf("malformed %s (crc %08h)", p.describe(), p.crc_field));
    if (open_frame != null)
      fail($sformatf("%s while frame %0d is paused", p.describe(), open_frame.frame.id));
    if (p.kind == jmm_mpacket::KIND_VERIFY) verify_packets.push_back(p);
    else respond_packets.push_back(p);
  endfunction

  // EXPRESS WAITING
  // An express frame waits from its head at the port until the merge takes
  // its first beat. Only the port is seen here, so the frame surely waits
  // until the port accepts the beat and may wait until its /S/.
  function bit express_surely_waiting(jmm_frame f, longint cycle);
    return f.head_cycle >= 0 && f.head_cycle <= cycle && (f.accept_cycle < 0 || cycle < f.accept_cycle);
  endfunction

  function bit express_maybe_waiting(jmm_frame f, longint cycle);
    return f.head_cycle >= 0 && f.head_cycle <= cycle &&
        (f.wire_start_cycle < 0 || cycle < f.wire_start_cycle);
  endfunction

  // No mPacket but an express frame starts while one waits. The start
  // decision lies a few cycles before the /S/, hence the margin.
  function void check_start_order(jmm_mpacket p);
    if (cfg.hold_possible || !cfg.link_up || model.link_change_cycle > p.start_cycle - 400) return;
    foreach (model.heads[i]) begin
      jmm_frame f = model.heads[i];
      if (express_surely_waiting(
              f, p.start_cycle
          ) && f.head_cycle <= p.start_cycle - start_order_margin)
        fail($sformatf(
             "%s started while express frame %0d waited since cycle %0d",
             p.describe(),
             f.id,
             f.head_cycle
             ));
    end
  endfunction

  // CUT TIMING
  // Every word of an mPacket-mode frame is held against the cut rule in its
  // decision cycle, K_cut cycles before the cycle of its last octet. The rule
  // asks for a cut when the cut is allowed after the word and an express
  // frame waits in that cycle, and forbids one otherwise. The first word
  // that breaks the rule is reported.
  function void cut_timing(jmm_expect e, jmm_mpacket p, int sent_before, bit was_cut);
    int words = p.body.size() / 8;
    longint data_start = p.start_octet + jmm_model_tx::header_octets;
    if (!cfg.check_cut_timing || cfg.hold_possible || p.error_end) return;
    if (model.link_change_cycle > p.start_cycle - 400) return;

    for (int w = 0; w < words; w++) begin
      int in_packet = 8 * (w + 1);
      int remaining = e.data.size() - sent_before - in_packet;
      bit cut_here = was_cut && w == words - 1;
      longint decision = jmm_model_tx::decision_cycle(data_start + 8 * w + 7);
      bit allowed = jmm_model_tx::cut_allowed(in_packet, remaining, e.add_frag_size);
      bit required = allowed && model.express_waiting(decision);
      if (allowed) kcut_words++;
      if (cut_here) kcut_cuts++;
      if (required) model_cuts++;
      if (required && !cut_here) begin
        missed_cuts++;
        fail($sformatf(
             "%s of frame %0d not cut after %0d octets, an express frame waits in decision cycle %0d (K_cut %0d)%s",
             p.describe(),
             e.frame.id,
             sent_before + in_packet,
             decision,
             jmm_model_tx::cut_lead_cycles,
             waiting_text(decision)
             ));
        return;
      end
      if (cut_here && !required) begin
        unexpected_cuts++;
        fail($sformatf(
             "%s of frame %0d cut after %0d octets, %s in decision cycle %0d (K_cut %0d)%s",
             p.describe(),
             e.frame.id,
             sent_before + in_packet,
             allowed ? "no express frame waits" : "no cut allowed",
             decision,
             jmm_model_tx::cut_lead_cycles,
             waiting_text(decision)
             ));
        return;
      end
    end
  endfunction

  // Express frames around a decision cycle, for the error text
  function string waiting_text(longint cycle);
    string text = "";
    foreach (model.heads[i])
    if (model.heads[i].head_cycle >= cycle - 12 && model.heads[i].head_cycle <= cycle + 12)
      text = {
        text,
        $sformatf(
            "; express frame %0d head %0d accepted %0d",
            model.heads[i].id,
            model.heads[i].head_cycle,
            model.heads[i].accept_cycle
        )
      };
    return text;
  endfunction

  // Cut rule results, as text
  function string kcut_text();
    return $sformatf(
        " %0d (stated), %0d cuts required, %0d missed, %0d unexpected",
        jmm_model_tx::cut_lead_cycles,
        model_cuts,
        missed_cuts,
        unexpected_cuts
    );
  endfunction

  // SMD-S(k mod 4) for the k-th mPacket-mode frame since reset or link up.
  // The moment of link up is not seen here, so after a link change a
  // restart at 0 is also accepted.
  function void check_frame_count(jmm_mpacket p);
    if (p.smd_number != frame_count % 4 &&
        !(p.smd_number == 0 && model.link_changes != link_changes_seen))
      fail($sformatf(
           "%s carries frame count %0d, expected %0d", p.describe(), p.smd_number, frame_count % 4
           ));
    frame_count = p.smd_number + 1;
    link_changes_seen = model.link_changes;
  endfunction

  function void ordered_set(bit [23:0] value, longint cycle);
    if ($test$plusargs("DEBUG") && cycle != last_set_cycle && cycle != last_set_cycle + 1)
      $display("%0d ordered sets on transmit start", cycle);
    if (value == WIRE_FAULT_LOCAL) local_fault_sets++;
    else if (value == WIRE_FAULT_REMOTE) remote_fault_sets++;
    else fail($sformatf("ordered set %06h on transmit", value));
    last_set_cycle = cycle;
  endfunction

  // END TO END
  function void rx_frame(jmm_rx_frame r);
    int stream = r.express;
    jmm_expect e;
    byte unsigned octets[];
    if (!cfg.loopback) return;
    delivered[stream]++;
    if (r.bad) delivered_bad[stream]++;
    if (rx_expected[stream].size() == 0) begin
      fail($sformatf(
           "%s stream delivered %0d octets%s with nothing expected",
           stream ? "express" : "preemptable",
           r.data.size(),
           r.bad ? " marked bad" : ""
           ));
      return;
    end
    e = rx_expected[stream].pop_front();
    if (r.bad != (e.ending != jmm_expect::END_GOOD || e.delivered_prefix >= 0)) begin
      fail($sformatf("frame delivered %s, sent %s", r.bad ? "bad" : "good", e.describe()));
      return;
    end
    e.delivered_data(octets);
    if (r.data.size() != octets.size()) begin
      fail($sformatf(
           "delivered %0d octets, expected %0d: %s", r.data.size(), octets.size(), e.describe()));
      return;
    end
    foreach (octets[i]) begin
      if (r.data[i] != octets[i]) begin
        fail($sformatf(
             "delivered octet %0d is %02h, sent %02h: %s", i, r.data[i], octets[i], e.describe()));
        return;
      end
    end
  endfunction

  // Number of frames still owed to the wire or to the receive streams.
  function int outstanding();
    int total = 0;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < model.expected[c].size(); i++)
      if (!model.expected[c][i].link_down && !model.expected[c][i].drop_allowed &&
          !(c == 0 && model.expected[c][i].client_either))
        total++;
      if (cfg.loopback) total += rx_expected[c].size();
      if (c == 0 && open_frame != null && model.link_changes == open_link_changes) total++;
    end
    return total;
  endfunction

  // Once traffic has drained, frames that may have been dropped were.
  function void settle();
    for (int c = 0; c < 2; c++)
    while (model.expected[c].size() > 0 &&
             (model.expected[c][0].link_down || model.expected[c][0].drop_allowed))
    retire_drops(c, 1);
  endfunction

  function void final_check();
    check_constants();
    settle();
    if (open_frame != null && model.link_changes != open_link_changes) paused_dropped();
    if (open_frame != null) fail($sformatf("frame %0d left paused", open_frame.frame.id));
    for (int c = 0; c < 2; c++) begin
      if (model.expected[c].size() > 0)
        fail($sformatf(
             "%0d %s frames never reached the wire, first %s",
             model.expected[c].size(),
             c ? "express" : "preemptable",
             model.expected[c][0].describe()
             ));
      if (cfg.loopback && rx_expected[c].size() > 0)
        fail($sformatf(
             "%0d frames never delivered on the %s stream, first %s",
             rx_expected[c].size(),
             c ? "express" : "preemptable",
             rx_expected[c][0].describe()
             ));
    end
  endfunction
endclass
