// TRANSMIT CONFIGURATION
// What the model assumes the block is set to. Tests change it together with
// the registers, at points where no frame is in flight.
class jmm_tx_cfg;
  bit [7:0] class_express = JMM_CLASS_EXPRESS_RESET;
  bit preempt_active;  // enabled, link up, verify disabled or succeeded
  int add_frag_size;
  int max_frame_octets = JMM_MAX_FRAME_LEN_RESET;  // with FCS
  bit link_up = 1;
  bit loopback = 1;
  bit strict_back_to_back;  // every gap is the deficit idle rule's gap
  bit hold_possible;  // a cut may happen without an express frame
  bit check_wait_bound;
  bit check_cut_timing = 1;  // every word held against the cut rule
  bit mode_uncertain;  // preemption active may change before the next header

  // A write takes effect in the cycle after it completes. The value before
  // the last timed write is kept for first beats around it.
  bit [7:0] class_express_before = JMM_CLASS_EXPRESS_RESET;
  longint class_express_from = -1;
  int max_frame_before = JMM_MAX_FRAME_LEN_RESET;
  longint max_frame_from = -1;

  function bit is_express(int cls);
    return class_express[cls];
  endfunction

  function void class_express_written(bit [7:0] value, longint complete_cycle);
    class_express_before = class_express;
    class_express = value;
    class_express_from = complete_cycle + 1;
  endfunction

  function void max_frame_written(int value, longint complete_cycle);
    max_frame_before = max_frame_octets;
    max_frame_octets = value;
    max_frame_from = complete_cycle + 1;
  endfunction

  function bit [7:0] class_express_at(longint cycle);
    return cycle < class_express_from ? class_express_before : class_express;
  endfunction

  function int max_frame_at(longint cycle);
    return cycle < max_frame_from ? max_frame_before : max_frame_octets;
  endfunction

  function int max_data_octets();
    return max_frame_octets - WIRE_CRC_OCTETS;
  endfunction
endclass

// EXPECTED WIRE FRAME
class jmm_expect;
  typedef enum {
    END_GOOD,
    END_ERROR,   // /E/ after a prefix of the data
    END_DROPPED  // nothing on the wire
  } end_e;

  jmm_frame frame;
  bit express_client;
  bit mpacket_mode;  // sent as SMD-S mPackets, else SMD-E
  bit mode_either;  // accepted while the active flag was changing
  bit client_either;  // accepted while CLASS_EXPRESS changed, in both client queues
  bit preempt_active;  // at the first beat
  bit mode_uncertain;
  byte unsigned data[];  // padded data of a good ending
  bit [31:0] fcs;
  bit link_down;  // accepted while the link was down
  bit drop_allowed;  // accepted near a link change
  int max_frame_octets;  // at the first beat
  int add_frag_size;  // latched with the mode
  longint queued_cycle;

  int delivered_prefix = -1;  // octets a paused frame dropped at link down leaves

  // filled in by resolve()
  end_e ending;
  int prefix;  // data octets before /E/
  int error_kind;  // transmit event of the outcome

  function void set_client(bit express);
    express_client = express;
    mpacket_mode = !express && preempt_active;
    mode_either = !express && mode_uncertain;
    frame.express = express;
  endfunction

  // tkeep of beat b (from 0) that the length field asks for
  function bit [7:0] keep_mask(int b);
    int last = frame.claimed_beats() - 1;
    if (b < last) return 8'hFF;
    return 8'((9'h1 << (frame.tuser_length - 8 * last)) - 1);
  endfunction

  // The outcome depends on gaps seen after the first beat, so it is worked
  // out when the frame reaches the wire. The first fault by beat wins, and
  // the over-length fault concerns beat N + 1.
  function void resolve();
    int length = frame.tuser_length;
    int actual = frame.data.size();
    int fault_beat = 1 << 30;
    int over_beat = 1 << 30;
    int keep_beat = frame.bad_keep_beat;
    bit underrun = 0;
    if (link_down) begin
      ending = END_DROPPED;
      prefix = 0;
      error_kind = express_client ? JMM_TXEV_EXP_DROP : JMM_TXEV_PRE_DROP;
      return;
    end

    if (length + WIRE_CRC_OCTETS > max_frame_octets)
      over_beat = (max_frame_octets - WIRE_CRC_OCTETS) / 8 + 1;

    // length mismatch: tlast early, tlast missing, or a beat whose tkeep is
    // not the mask of L
    if (length == 0) fault_beat = 1;
    else begin
      if (actual != length)
        fault_beat = frame.beats() < frame.claimed_beats() ? frame.beats() : frame.claimed_beats();
      if (keep_beat >= 0 && keep_beat < frame.beats() && keep_beat < frame.claimed_beats() &&
          frame.bad_keep != keep_mask(keep_beat) && keep_beat + 1 < fault_beat)
        fault_beat = keep_beat + 1;
    end

    // underrun: the gap stands in place of the beat it delays
    if (frame.underrun_beats >= 0 && frame.underrun_beats + 1 <= fault_beat) begin
      fault_beat = frame.underrun_beats + 1;
      underrun   = 1;
    end

    if (over_beat < 1 << 30 && over_beat <= fault_beat) begin
      ending = END_ERROR;
      prefix = 8 * (over_beat - 1);
      error_kind = express_client ? JMM_TXEV_EXP_ERROR : JMM_TXEV_PRE_ERROR;
    end else if (fault_beat == 1 << 30) begin
      ending = END_GOOD;
      prefix = data.size();
      error_kind = express_client ? JMM_TXEV_EXP_FRAME : JMM_TXEV_PRE_FRAME;
    end else begin
      ending = END_ERROR;
      prefix = 8 * (fault_beat - 1);
      if (underrun) error_kind = express_client ? JMM_TXEV_EXP_UNDERRUN : JMM_TXEV_PRE_UNDERRUN;
      else error_kind = express_client ? JMM_TXEV_EXP_ERROR : JMM_TXEV_PRE_ERROR;
    end
  endfunction

  // Data the receive side delivers in loopback: all octets but the last
  // four of the mPacket, or one zero octet when none is left.
  function void delivered_data(output byte unsigned octets[]);
    if (delivered_prefix >= 0) begin
      octets = new[delivered_prefix > 0 ? delivered_prefix : 1];
      foreach (octets[i]) octets[i] = delivered_prefix > 0 ? data[i] : 8'h00;
    end else if (ending == END_GOOD) begin
      octets = data;
    end else if (prefix > WIRE_CRC_OCTETS) begin
      octets = new[prefix - WIRE_CRC_OCTETS];
      foreach (octets[i]) octets[i] = frame.data[i];
    end else begin
      octets = new[1];
      octets[0] = 8'h00;
    end
  endfunction

  // Data octets of the smallest non-final mPacket
  function int min_fragment();
    return jmm_model_tx::min_fragment(add_frag_size);
  endfunction

  function string describe();
    return $sformatf(
        "%s %s %s %0d octets fcs %08h %s",
        frame.describe(),
        express_client ? "express" : "preemptable",
        mpacket_mode ? "SMD-S" : "SMD-E",
        data.size(),
        fcs,
        ending.name()
    );
  endfunction
endclass

// TRANSMIT MODEL
// Predicts the mPacket of every frame the bridge hands over, in client order.
class jmm_model_tx;
  // Figures of the specification, kept apart from the design's include files
  static const int cut_lead_cycles = 5;  // K_cut
  static const int waiting_delay_cycles = 1;  // waiting from the cycle after instant (a)
  static const int start_lead_cycles = 5;  // start decision to a lane 0 /S/, Express wait
  static const int header_octets = 8;
  static const int remainder_octets = 60;  // least frame data after a cut
  static const int verify_octets = 60;
  static const bit [31:0] verify_mcrc = 32'hFBED_8908;  // mCRC section

  jmm_tx_cfg cfg;
  jmm_expect expected[2][$];  // [1] express client, [0] preemptable client

  int unsigned events[JMM_TXEV_W];  // counter predictions by transmit event
  longint link_change_cycle = -1000000;
  int link_changes;
  int margin_before = 40;  // cycles around a link change where a drop
  int margin_after = 40;  // and a send are both allowed
  jmm_frame heads[$];  // express-client frames presented, for the cut timing
  int either_frames;  // frames left to either client by a CLASS_EXPRESS change

  function new(jmm_tx_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    expected[0].delete();
    expected[1].delete();
    heads.delete();
  endfunction

  // Called when the fault state on the receive XGMII changes. Frames
  // accepted from margin_before cycles earlier may go either way, because
  // the block follows within a few cycles.
  function void link_changed(bit up);
    cfg.link_up = up;
    link_change_cycle = jmm_now();
    link_changes++;
    if ($test$plusargs("DEBUG"))
      $display("%0d model link %s", link_change_cycle, up ? "up" : "down");
    for (int c = 0; c < 2; c++)
    foreach (expected[c][i])
    if (expected[c][i].queued_cycle >= link_change_cycle - margin_before)
      expected[c][i].drop_allowed = 1;
  endfunction

  // One simulator passes only fixed-size arrays to an open DPI array, so the
  // data is copied into a buffer of the largest length field.
  static byte unsigned crc_buffer[1 << JMM_LEN_W];

  static function bit [31:0] fcs_of(const ref byte unsigned data[]);
    return crc_prefix(data, data.size());
  endfunction

  // CRC of the first octets of a frame, the FCS value before the mCRC XOR
  static function bit [31:0] crc_prefix(const ref byte unsigned data[], input int octets);
    for (int i = 0; i < octets; i++) crc_buffer[i] = data[i];
    return jmm_crc32(0, crc_buffer, octets);
  endfunction

  // mCRC after the first octets of a frame, inverted in the C library
  static function bit [31:0] mcrc_prefix(const ref byte unsigned data[], input int octets);
    for (int i = 0; i < octets; i++) crc_buffer[i] = data[i];
    return jmm_mcrc32(crc_buffer, octets);
  endfunction

  // CUT RULE
  static function int min_fragment(int add_frag_size);
    return 64 * (1 + add_frag_size);
  endfunction

  // A word may end an mPacket once the mPacket holds the minimum fragment
  // and 60 octets of the frame remain after it.
  static function bit cut_allowed(int in_packet, int remaining, int add_frag_size);
    return in_packet >= min_fragment(add_frag_size) && remaining >= remainder_octets;
  endfunction

  // Decision cycle of the data word whose last octet is at this position
  static function longint decision_cycle(longint last_octet);
    return last_octet / 8 - cut_lead_cycles;
  endfunction

  // An express frame waits from the cycle after its instant (a) until the
  // merge takes its first beat. The head cycle is instant (a) while gates
  // are open.
  function bit express_waiting(longint cycle);
    foreach (heads[i])
    if (heads[i].head_cycle >= 0 && heads[i].head_cycle + waiting_delay_cycles <= cycle &&
          (heads[i].accept_cycle < 0 || cycle < heads[i].accept_cycle))
      return 1;
    return 0;
  endfunction

  // Called by the bridge at the cycle the first beat is taken. A frame
  // whose client is open goes into both queues until the wire shows it.
  function void frame_accepted(jmm_frame f);
    jmm_expect e = predict(f);
    e.queued_cycle = jmm_now();
    expected[e.express_client].push_back(e);
    if (e.client_either) begin
      expected[!e.express_client].push_back(e);
      either_frames++;
    end
  endfunction

  // The client selects from the classes eligible two cycles before it takes
  // the first beat, so a CLASS_EXPRESS change that takes effect in one of
  // the two cycles after that leaves either client. MAX_FRAME_LEN is the
  // value in the cycle of the first beat.
  function jmm_expect predict(jmm_frame f);
    jmm_expect e = new();
    int octets;
    bit [7:0] map_now = cfg.class_express_at(jmm_now());
    bit [7:0] map_selected = cfg.class_express_at(jmm_now() - 2);
    e.frame = f;
    e.preempt_active = cfg.preempt_active;
    e.mode_uncertain = cfg.mode_uncertain;
    e.set_client(map_now[f.cls]);
    e.client_either = map_now[f.cls] != map_selected[f.cls];
    e.max_frame_octets = cfg.max_frame_at(jmm_now());
    e.add_frag_size = cfg.add_frag_size;

    octets = f.data.size() < WIRE_MIN_DATA_OCTETS ? WIRE_MIN_DATA_OCTETS : f.data.size();
    e.data = new[octets];
    foreach (e.data[i]) e.data[i] = i < f.data.size() ? f.data[i] : 8'h00;
    e.fcs = fcs_of(e.data);

    e.link_down = !cfg.link_up;
    e.drop_allowed = jmm_now() - link_change_cycle < margin_after;
    return e;
  endfunction

  // Called by the bridge when a frame's first beat is first presented.
  function void frame_presented(jmm_frame f);
    if (!cfg.is_express(f.cls)) return;
    heads.push_back(f);
    while (heads.size() > 512 || (heads.size() > 0 && (heads[0].head_cycle < jmm_now() - 20000 ||
           (heads[0].wire_start_cycle >= 0 && heads[0].wire_start_cycle < jmm_now() - 4000))))
    void'(heads.pop_front());
  endfunction

  function void count(int event_index);
    events[event_index]++;
  endfunction
endclass

// FULL-LOAD WIRE PLAN
// Lays out the wire by the rules of the specification for preemptable
// frames that are all ready and express frames with known arrival cycles.
// It gives the mPackets the cut rule asks for, independently of the design.
class jmm_wire_plan;
  // inputs
  int add_frag_size;
  int waiting_delay = jmm_model_tx::waiting_delay_cycles;
  int express_latency;  // L_idle, measured by the tests
  longint first_start;  // octet of the first preemptable /S/
  int deficit;  // DIC before the first /S/
  int preemptable_lengths[$];
  longint express_arrivals[$];
  int express_lengths[$];
  int express_classes[$];

  // results, per preemptable frame in wire order
  longint frame_starts[$];  // octet of the first /S/
  int frame_mpackets[$];
  longint express_starts[$];  // octet of each express /S/, -1 if not sent
  bit keep_trace;
  string trace[$];

  // The start decision of a new /S/ lies this many cycles before its word.
  static function int start_lead(longint octet);
    return octet % 8 == 0 ? jmm_model_tx::start_lead_cycles : jmm_model_tx::start_lead_cycles - 1;
  endfunction

  // GAP
  function longint next_start(longint end_octet);
    int rest = int'((end_octet + 12) % 4);
    if (rest == 0) return end_octet + 12;
    if (deficit + rest <= 3) begin
      deficit += rest;
      return end_octet + 12 - rest;
    end
    deficit -= 4 - rest;
    return end_octet + 12 + 4 - rest;
  endfunction

  // Earliest express frame waiting in this cycle, or -1
  function int express_seen(const ref longint heads[$], input longint cycle);
    int found = -1;
    foreach (heads[i])
    if (express_starts[i] < 0 && heads[i] + waiting_delay <= cycle &&
          (found < 0 || heads[i] < heads[found]))
      found = i;
    return found;
  endfunction

  function void run();
    longint heads[$];  // instant (a) of each express frame
    longint position = first_start;
    int next_frame = 0;
    int open_frame = -1;  // index of the paused frame
    int open_sent = 0;

    frame_starts.delete();
    frame_mpackets.delete();
    express_starts.delete();
    heads = express_arrivals;
    foreach (express_arrivals[i]) express_starts.push_back(-1);

    while (next_frame < preemptable_lengths.size() || open_frame >= 0) begin
      longint decision = position / 8 - start_lead(position);
      int express = express_seen(heads, decision);
      longint end_octet;

      if (express >= 0) begin
        int octets = express_lengths[express] < 60 ? 60 : express_lengths[express];
        // An express frame seen too late for this slot leaves the wire idle
        // until its idle-link /S/ in lane 0.
        if (position / 8 - heads[express] < express_latency)
          position = 8 * (heads[express] + express_latency);
        express_starts[express] = position;
        if (keep_trace)
          trace.push_back($sformatf("%0d express %0d head %0d", position, express, heads[express]));
        end_octet = position + jmm_model_tx::header_octets + octets + 4;
        // The next frame of its class shows once this one's beats are
        // taken, the first of them L_idle - 1 cycles before its /S/.
        foreach (heads[i])
        if (i > express && express_starts[i] < 0 && express_classes[i] == express_classes[express] &&
              heads[i] < position / 8 - express_latency + 1 + (octets + 7) / 8)
          heads[i] = position / 8 - express_latency + 1 + (octets + 7) / 8;
      end else begin
        int length;
        int sent;
        int in_packet = 0;
        bit cut = 0;
        if (open_frame < 0) begin
          open_frame = next_frame++;
          open_sent = 0;
          frame_starts.push_back(position);
          frame_mpackets.push_back(0);
        end
        length = preemptable_lengths[open_frame] < 60 ? 60 : preemptable_lengths[open_frame];
        sent = open_sent;
        frame_mpackets[open_frame]++;

        // words in order, each decided K_cut cycles before its last octet
        while (!cut && sent < length) begin
          int word = length - sent < 8 ? length - sent : 8;
          longint last_octet = position + jmm_model_tx::header_octets + in_packet + word - 1;
          longint cycle = jmm_model_tx::decision_cycle(last_octet);
          in_packet += word;
          sent += word;
          if (jmm_model_tx::cut_allowed(in_packet, length - sent, add_frag_size) &&
              express_seen(heads, cycle) >= 0)
            cut = 1;
        end
        end_octet = position + jmm_model_tx::header_octets + in_packet + 4;
        if (keep_trace)
          trace.push_back($sformatf(
                          "%0d frame %0d data %0d%s", position, open_frame, in_packet, cut ? " cut" : ""));
        open_sent = sent;
        if (!cut) open_frame = -1;
      end
      position = next_start(end_octet);
    end
  endfunction

  // mPackets of frames first to last - 1
  function int mpackets(int first, int last);
    int total = 0;
    for (int i = first; i < last; i++) total += frame_mpackets[i];
    return total;
  endfunction

  function real fragments(int first, int last);
    return real'(mpackets(first, last)) / real'(last - first);
  endfunction

  // Express wire cost, header, data, CRC and average gap, between two octets
  function longint express_cost(longint from_octet, longint to_octet);
    longint total = 0;
    foreach (express_starts[i])
    if (express_starts[i] >= from_octet && express_starts[i] < to_octet)
      total += (express_lengths[i] < 60 ? 60 : express_lengths[i]) + 24;
    return total;
  endfunction
endclass
