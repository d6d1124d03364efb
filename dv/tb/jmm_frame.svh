// FRAME ITEM
// One frame as the bridge presents it on a class port. The error fields
// describe what the bridge does wrong on purpose.
class jmm_frame;
  static int               next_id                             = 0;

  rand int unsigned        length;  // data octets without FCS
  rand bit          [ 2:0] cls;
  rand bit                 ts_request;
  rand bit          [15:0] tag;

  constraint length_range_c {length inside {[1 : 1514]};}

  int id;
  byte unsigned data[];
  int unsigned tuser_length;  // length field on the first beat
  int gap_after_beat = -1;  // tvalid dropped after this beat
  int gap_cycles = 0;
  int bad_keep_beat = -1;  // beat driven with bad_keep in place of its mask
  bit [7:0] bad_keep;
  longint arrival_cycle = 0;  // earliest cycle the first beat shows

  // filled in by the bridge and the scoreboard
  longint head_cycle = -1;  // first beat presented on the port
  longint accept_cycle = -1;  // first beat accepted
  longint last_cycle = -1;  // tlast beat accepted
  longint wire_start_cycle = -1;  // cycle of the /S/ word
  int underrun_beats = -1;  // beats taken before the gap cycle
  bit express;
  int mpackets;  // on the wire, first and continuations
  int fragment_counts[$];  // of its continuations, in order
  int fragment_sizes[$];  // data octets of each mPacket
  int wire_start_lane = -1;
  longint end_cycle = -1;  // /T/ word of its last mPacket so far
  bit finished;  // last mPacket on the wire, or dropped

  function new();
    id = next_id++;
  endfunction

  function void post_randomize();
    fill();
  endfunction

  // Payload from $urandom, the size kept out of the solver.
  function void fill();
    data = new[length];
    foreach (data[i]) data[i] = $urandom;
    tuser_length = length;
  endfunction

  function void set_length(int unsigned octets);
    length = octets;
    fill();
  endfunction

  function int beats();
    return (data.size() + 7) / 8;
  endfunction

  // Beat counts as the block sees them
  function int claimed_beats();
    return (tuser_length + 7) / 8;
  endfunction

  function string describe();
    return
        $sformatf("frame %0d class %0d length %0d tuser %0d", id, cls, data.size(), tuser_length);
  endfunction
endclass

// BURST OF ARRIVALS
// Randomized once per burst, since the solver is slow in one simulator.
class jmm_burst;
  rand int unsigned frames;
  rand int unsigned spacing;  // most cycles between arrivals
  rand int unsigned pause;  // idle cycles before the burst
  rand bit [7:0]    classes;  // classes the burst draws from

  constraint shape_c {
    frames inside {[1 : 32]};
    spacing dist {
      0 := 6,
      [1 : 8] := 2,
      [9 : 200] := 1
    };
    pause dist {
      0 := 4,
      [1 : 2000] := 1
    };
    classes != 0;
  }

  function int pick_class();
    int choice;
    do choice = $urandom_range(7, 0); while (!classes[choice]);
    return choice;
  endfunction
endclass

// WIRE PACKET
// One mPacket as decoded from the transmit XGMII, from /S/ to its ending.
class jmm_mpacket;
  typedef enum {
    KIND_EXPRESS,
    KIND_START,
    KIND_CONTINUATION,
    KIND_VERIFY,
    KIND_RESPOND,
    KIND_UNKNOWN
  } kind_e;

  longint start_octet;  // absolute octet index of /S/
  int start_lane;
  longint end_octet;  // position of the /T/, also after an /E/
  longint error_octet = -1;  // position of the /E/
  longint start_cycle;
  longint end_cycle;
  bit error_end;  // ended by /E/
  int gap_before = -1;  // octets from the previous ending to /S/
  byte unsigned raw[$];  // octets after /S/ up to the ending

  kind_e kind;
  int smd_number;  // n of SMD-S(n) or SMD-C(n)
  int frag_count;  // 0..3 for continuations
  bit [7:0] smd;
  bit header_ok;
  byte unsigned body[];  // octets between header and the last four
  bit [31:0] crc_field;  // last four octets, octet k at [8k+7:8k]

  function void decode();
    int header;
    header_ok = 1;
    kind = KIND_UNKNOWN;
    smd = 0;
    smd_number = -1;
    frag_count = -1;
    if (raw.size() < 7) begin
      header_ok = 0;
      body = new[0];
      return;
    end

    for (int i = 0; i < 5; i++) if (raw[i] != 8'h55) header_ok = 0;
    if (raw[5] == 8'h55) begin
      smd = raw[6];
      case (raw[6])
        8'hD5:   kind = KIND_EXPRESS;
        8'h07:   kind = KIND_VERIFY;
        8'h19:   kind = KIND_RESPOND;
        8'hE6: begin
          kind = KIND_START;
          smd_number = 0;
        end
        8'h4C: begin
          kind = KIND_START;
          smd_number = 1;
        end
        8'h7F: begin
          kind = KIND_START;
          smd_number = 2;
        end
        8'hB3: begin
          kind = KIND_START;
          smd_number = 3;
        end
        default: header_ok = 0;
      endcase
    end else begin
      smd  = raw[5];
      kind = KIND_CONTINUATION;
      case (raw[5])
        8'h61: smd_number = 0;
        8'h52: smd_number = 1;
        8'h9E: smd_number = 2;
        8'h2A: smd_number = 3;
        default: begin
          kind = KIND_UNKNOWN;
          header_ok = 0;
        end
      endcase
      case (raw[6])
        8'hE6:   frag_count = 0;
        8'h4C:   frag_count = 1;
        8'h7F:   frag_count = 2;
        8'hB3:   frag_count = 3;
        default: header_ok = 0;
      endcase
    end

    header = 7;
    if (raw.size() >= header + 4) begin
      body = new[raw.size() - header - 4];
      foreach (body[i]) body[i] = raw[header+i];
      for (int k = 0; k < 4; k++) crc_field[8*k+:8] = raw[raw.size()-4+k];
    end else begin
      body = new[raw.size() > header ? raw.size() - header : 0];
      foreach (body[i]) body[i] = raw[header+i];
      crc_field = 'x;
    end
  endfunction

  // Lane of the last octet before the ending
  function int end_lane();
    return int'(((error_end ? error_octet : end_octet) + 7) % 8);
  endfunction

  function string describe();
    return $sformatf(
        "mPacket %s smd %02h at octet %0d lane %0d, %0d octets%s",
        kind.name(),
        smd,
        start_octet,
        start_lane,
        raw.size(),
        error_end ? " ending /E/" : ""
    );
  endfunction
endclass

// RECEIVED FRAME
class jmm_rx_frame;
  bit                  express;
  byte unsigned        data       [$];
  bit                  bad;
  bit           [95:0] tuser;
  longint              last_cycle;
endclass
