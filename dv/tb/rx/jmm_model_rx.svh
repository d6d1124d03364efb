class jmm_rx_item;
  byte unsigned data[$];
  bit bad;
  bit express;
  int seq = -1;  // wire item that ended the frame
  string cause;
  bit [95:0] tuser;
  realtime due_time;  // ending word on xgmii_rxd
  realtime seen_time;  // tlast beat
  realtime start_time;  // /S/ word on xgmii_rxd, express frames
  int start_lane;

  function string describe();
    return $sformatf(
        "%s frame of %0d octets, %s%s%s",
        express ? "express" : "preemptable",
        data.size(),
        bad ? "bad" : "good",
        cause != "" ? ", " : "",
        cause
    );
  endfunction

  function string first_difference(jmm_rx_item other);
    int n = data.size() < other.data.size() ? data.size() : other.data.size();
    for (int i = 0; i < n; i++)
    if (data[i] != other.data[i])
      return $sformatf("octet %0d is %02h, expected %02h", i, other.data[i], data[i]);
    if (data.size() != other.data.size())
      return $sformatf("length %0d, expected %0d", other.data.size(), data.size());
    return "";
  endfunction
endclass

class jmm_model_rx;
  int max_frame_len = JMM_MAX_FRAME_LEN_RESET;
  int max_frame_before = JMM_MAX_FRAME_LEN_RESET;  // value before the last timed write
  longint max_frame_from = -1;  // first cycle of max_frame_len
  static const int max_frame_delay = 3;  // value used this many cycles after the /T/ word

  jmm_rx_item express_queue[$];
  jmm_rx_item preempt_queue[$];
  int unsigned counts[string];
  int causes[string];  // bad frames by the rule that closed them
  string log[$];
  int verify_received;
  realtime verify_end_times[$];  // valid SMD-V ending words
  int respond_received;
  int start_lanes[8];
  int end_lanes[8];  // lane of the last octet before the ending

  // OPEN PREEMPTABLE FRAME
  bit open;
  int open_count;
  int next_frag;
  int open_packets;
  byte unsigned open_data[$];

  int fault_state;  // 0 none, 1 local, 2 remote
  bit closed_at_header;  // the mPacket in flight already closed the open frame
  int resets;

  function new();
    clear_counts();
  endfunction

  function void clear_counts();
    string names[8] = '{
        "RX_EXP_FRAMES",
        "RX_EXP_ERRORS",
        "RX_PRE_FRAMES",
        "RX_PRE_ERRORS",
        "ASM_ERROR",
        "SMD_ERROR",
        "ASM_OK",
        "FRAG_RX"
    };
    foreach (names[i]) counts[names[i]] = 0;
    causes.delete();
    causes["CRC"] = 0;
  endfunction

  function void count(string name);
    counts[name] = counts[name] + 1;
  endfunction

  // Reset of the block: no open frame, link fault state none
  function void reset();
    open = 1'b0;
    open_data.delete();
    fault_state = 0;
    express_queue.delete();
    preempt_queue.delete();
  endfunction

  // A write that completes in cycle c takes effect in cycle c + 1.
  function void max_frame_written(int value, longint complete_cycle);
    max_frame_before = max_frame_len;
    max_frame_len = value;
    max_frame_from = complete_cycle + 1;
  endfunction

  // The /T/ word is on xgmii_rxd in the cycle after the edge it was driven at.
  function int max_frame_for(jmm_link_packet mp);
    longint cycle = jmm_cycle_at(mp.end_time) + 1 + max_frame_delay;
    return cycle < max_frame_from ? max_frame_before : max_frame_len;
  endfunction

  static function int index_of(bit [7:0] value, bit [7:0] values[4]);
    foreach (values[i]) if (values[i] == value) return i;
    return -1;
  endfunction

  // DELIVERY
  function void deliver(bit express, byte unsigned data[$], bit bad, jmm_link_packet item,
                        string cause);
    jmm_rx_item frame = new();
    frame.express = express;
    frame.data = data;
    if (frame.data.size() == 0) frame.data.push_back(8'h00);
    frame.bad = bad;
    frame.seq = item.seq;
    frame.due_time = item.end_time;
    frame.cause = cause;
    frame.start_time = item.start_time;
    frame.start_lane = item.start_lane;
    if (cause != "") causes[cause] = causes.exists(cause) ? causes[cause] + 1 : 1;
    jmm_cover::rx_close(this, express, cause);
    if (express) begin
      express_queue.push_back(frame);
      count(bad ? "RX_EXP_ERRORS" : "RX_EXP_FRAMES");
    end else begin
      preempt_queue.push_back(frame);
      count(bad ? "RX_PRE_ERRORS" : "RX_PRE_FRAMES");
    end
    log.push_back($sformatf("#%0d -> %s", item.seq, frame.describe()));
  endfunction

  function void close_open(jmm_link_packet item, string cause);
    deliver(1'b0, open_data, 1'b1, item, cause);
    open = 1'b0;
    open_data.delete();
  endfunction

  // End of an SMD-S or accepted SMD-C mPacket
  function void end_mpacket(jmm_link_packet mp, bit first);
    bit [31:0] fcs = jmm_partner::crc_of(open_data);
    bit [31:0] mcrc = jmm_partner::mcrc_of(open_data);
    string cause = "";
    if (!mp.normal_end) cause = "abnormal end";
    else if (first && mp.payload.size() < 64) cause = "runt";
    else if (open_data.size() + 4 > max_frame_for(mp)) cause = "over-length";
    else if (mp.crc_field() == mcrc) return;
    else if (mp.crc_field() != fcs) cause = "CRC";
    if (cause == "" && open_packets > 1) count("ASM_OK");
    deliver(1'b0, open_data, cause != "", mp, cause);
    open = 1'b0;
    open_data.delete();
  endfunction

  // RECEIVE RULES
  function void process(jmm_link_packet mp);
    bit [7:0] starts[4] = '{WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3};
    bit [7:0] conts[4] = '{WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3};
    bit [7:0] frags[4] = '{WIRE_FRAG_0, WIRE_FRAG_1, WIRE_FRAG_2, WIRE_FRAG_3};
    int n;
    int fragment;
    log.push_back($sformatf("wire %s", mp.describe()));

    if (mp.kind == jmm_link_packet::MP_RESET) begin
      resets++;
      reset();
      return;
    end

    // SMD-S, or an SMD-C that does not match, closes the open frame at its header
    if (mp.kind == jmm_link_packet::MP_HEADER) begin
      closed_at_header = 1'b0;
      if (!open) return;
      if (mp.octet6 == WIRE_PREAMBLE && index_of(mp.octet7, starts) >= 0) begin
        count("ASM_ERROR");
        close_open(mp, "new start");
        closed_at_header = 1'b1;
      end
      n = index_of(mp.octet6, conts);
      fragment = index_of(mp.octet7, frags);
      if (n >= 0 && fragment >= 0 && (n != open_count || fragment != next_frag)) begin
        count("ASM_ERROR");
        close_open(mp, "sequence");
        closed_at_header = 1'b1;
      end
      return;
    end

    // A level rises on any change to local or remote fault
    if (mp.kind == jmm_link_packet::MP_LINK) begin
      if (mp.fault_state != 0 && mp.fault_state != fault_state && open)
        close_open(mp, "link fault");
      fault_state = mp.fault_state;
      return;
    end

    start_lanes[mp.start_lane]++;
    end_lanes[(mp.start_lane+mp.header_octets-1+mp.payload.size())%8]++;
    jmm_cover::rx_header(this, mp.header_octets, mp.octet6, mp.octet7);

    // Header form from octet 6
    if (mp.header_octets < 8) begin
      count("SMD_ERROR");
      jmm_cover::rx_smd_error(this, "short");
      return;
    end

    if (mp.octet6 == WIRE_PREAMBLE) begin
      if (mp.octet7 == WIRE_SMD_E) begin
        bit [31:0] fcs = jmm_partner::crc_of(mp.data);
        string cause = "";
        if (!mp.normal_end) cause = "abnormal end";
        else if (mp.payload.size() < 64) cause = "runt";
        else if (mp.data.size() + 4 > max_frame_for(mp)) cause = "over-length";
        else if (mp.crc_field() != fcs) cause = "CRC";
        deliver(1'b1, mp.data, cause != "", mp, cause);
        return;
      end
      if (mp.octet7 == WIRE_SMD_V || mp.octet7 == WIRE_SMD_R) begin
        if (jmm_partner::verify_valid(mp)) begin
          if (mp.octet7 == WIRE_SMD_V) begin
            verify_received++;
            verify_end_times.push_back(mp.end_time);
          end else respond_received++;
        end
        return;
      end
      n = index_of(mp.octet7, starts);
      if (n < 0) begin
        count("SMD_ERROR");
        jmm_cover::rx_smd_error(this, "smd");
        return;
      end
      if (open) begin
        count("ASM_ERROR");
        close_open(mp, "new start");
      end
      closed_at_header = 1'b0;
      open = 1'b1;
      open_count = n;
      next_frag = 0;
      open_packets = 1;
      open_data = mp.data;
      end_mpacket(mp, 1'b1);
      return;
    end

    n = index_of(mp.octet6, conts);
    fragment = index_of(mp.octet7, frags);
    if (closed_at_header) begin
      closed_at_header = 1'b0;
      return;
    end
    if (n < 0 || fragment < 0 || !open) begin
      count("SMD_ERROR");
      jmm_cover::rx_smd_error(this, n < 0 ? "octet6" : fragment < 0 ? "frag_octet" : "no_open");
      return;
    end
    if (n != open_count || fragment != next_frag) begin
      count("ASM_ERROR");
      close_open(mp, "sequence");
      return;
    end
    count("FRAG_RX");
    jmm_cover::rx_fragment(this, fragment, open_packets);
    next_frag = (next_frag + 1) & 3;
    open_packets++;
    foreach (mp.data[i]) open_data.push_back(mp.data[i]);
    end_mpacket(mp, 1'b0);
  endfunction

  function int pending();
    return express_queue.size() + preempt_queue.size();
  endfunction
endclass
