// Unit testbench of the transmit MAC merge with the CRC engines and zlib's crc32
`include "jmm_defs.vh"

import "DPI-C" function int unsigned txm_crc32_octet(
  input int unsigned  crc,
  input byte unsigned octet
);

interface tb_txm_client_if (
    input logic clk
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tvalid;
  logic        tready;
  logic        tlast;
  logic [31:0] tuser;
  logic        start_ok;
  logic        pending;
endinterface

// SHARED TESTBENCH STATE
class txm_env;
  static string       test_name     = "";
  static bit          ended         = 0;
  static int          cycle         = 0;
  static int          epoch         = 0;
  static int          error_count   = 0;
  static int unsigned max_frame_len = 1518;

  static function void fail(string message);
    error_count++;
    if (!ended) begin
      ended = 1;
      $display("TEST %s FAILED: %s", test_name, message);
      $error("%s", message);
      $finish;
    end
  endfunction

  static function int unsigned crc32(byte unsigned octets[$]);
    int unsigned crc = 0;
    foreach (octets[i]) crc = txm_crc32_octet(crc, octets[i]);
    return crc;
  endfunction
endclass

// FRAME DESCRIPTOR
typedef enum int {
  FAULT_NONE,
  FAULT_UNDERRUN,
  FAULT_EARLY_LAST,
  FAULT_LATE_LAST,
  FAULT_KEEP,
  FAULT_ZERO_LENGTH
} txm_fault_e;

typedef enum int {
  OUTCOME_GOOD,
  OUTCOME_LENGTH,
  OUTCOME_UNDERRUN,
  OUTCOME_OVER
} txm_outcome_e;

class txm_frame;
  rand int unsigned        len;
  rand bit                 tsreq;
  rand bit          [15:0] tag;
  rand int unsigned        gap;

  int unsigned             min_len         = 1;
  int unsigned             max_len         = 1514;
  int unsigned             max_gap         = 8;
  txm_fault_e              fault           = FAULT_NONE;
  int unsigned             fault_beat      = 0;  // beat before which the gap falls, or extra beats
  int unsigned             fault_cycles    = 1;
  bit                      immediate       = 0;  // offered in the cycle start_ok is seen
  byte unsigned            octets      [];

  constraint c_len {len inside {[min_len : max_len]};}
  constraint c_gap {
    if (max_gap == 0) {
      gap == 0;
    } else {
      gap <= max_gap;
      gap dist {
        0 :/ 60,
        [1 : max_gap] :/ 40
      };
    }
  }

  function void post_randomize();
    octets = new[len];
    foreach (octets[i]) octets[i] = 8'($urandom);
  endfunction

  function int unsigned beats();
    return (len == 0) ? 1 : (len + 7) / 8;
  endfunction
endclass

// WHAT THE MERGE TOOK FROM A CLIENT
class txm_record;
  int client;
  int unsigned len;
  bit tsreq;
  bit [15:0] tag;
  byte unsigned beat_octets[$];
  bit [7:0] beat_keep[$];
  bit beat_last[$];
  int gap_beat = -1;  // beats taken before the first gap cycle
  int accept_cycle;
  int ready_cycle;  // frame ready and announced as pending
  int last_cycle;
  bit complete = 0;
  txm_outcome_e outcome;
  byte unsigned expect_octets[$];
  bit matched = 0;
  int unsigned max_frame_len;  // register value while the frame was taken

  // Outcome by the rules of the egress errors, first fault in beat order
  function void finish();
    int unsigned n = (len + 7) / 8;
    int unsigned limit_octets = ((txm_env::max_frame_len - 4) / 8) * 8;
    bit over = (len + 4 > txm_env::max_frame_len);
    max_frame_len = txm_env::max_frame_len;
    outcome = OUTCOME_GOOD;
    expect_octets.delete();
    for (int b = 0; b < beat_last.size(); b++) begin
      bit [7:0] mask;
      int unsigned left = (b * 8 < len) ? len - b * 8 : 0;
      mask = (left >= 8) ? 8'hFF : 8'((1 << left) - 1);
      if (over && b == limit_octets / 8) begin
        outcome = OUTCOME_OVER;
        break;
      end
      if (gap_beat == b) begin
        outcome = OUTCOME_UNDERRUN;
        break;
      end
      if (len == 0 || (b < n - 1 && beat_last[b]) || (b == n - 1 && !beat_last[b]) ||
          (b == n - 1 && beat_keep[b] != mask)) begin
        outcome = OUTCOME_LENGTH;
        break;
      end
      for (int k = 0; k < 8; k++) begin
        if (b * 8 + k < len) expect_octets.push_back(beat_octets[b*8+k]);
      end
    end
    if (outcome == OUTCOME_GOOD) begin
      while (expect_octets.size() < 60) expect_octets.push_back(8'h00);
    end
    complete = 1;
  endfunction
endclass

// WHAT APPEARED ON THE WIRE
class txm_wire_frame;
  int start_cycle;
  int start_lane;
  longint start_pos;
  longint term_pos;
  int term_cycle;
  int smd_cycle;
  int smd_lane;
  bit [7:0] smd;
  bit [7:0] header6;  // preamble, or SMD-C with the fragment count in the SMD place
  byte unsigned octets[$];  // after the SMD, CRC included
  bit error_end;
  int gap;  // from the previous /T/, -1 for the first
  // Filled in by the scoreboard
  int client = -1;
  bit uncuttable;  // preemptable frame sent with SMD-E
  int afs = 0;
  bit mcrc_end;
endclass

// REASSEMBLY OF A PREEMPTABLE FRAME
class txm_pre_reassembly;
  int           first_index;
  int           frame_count;
  int           continuations                            = 0;
  int           mpackets     [$];  // wire frame indices
  byte unsigned data         [$];
  txm_record    rec;
endclass

// CLIENT DRIVER
// Offers each frame when start_ok allows it, either in the cycle start_ok is
// high or in the next one, and records what the merge takes.
class txm_driver;
  virtual tb_txm_client_if vif;
  int                      client;
  txm_frame                queue                                                 [$];
  txm_record               records                                               [$];
  bit                      pending;  // frame ready and its first beat not taken
  bit                      busy;
  bit                      committed;  // next frame committed in the tlast cycle
  int                      ready_cycle;
  int                      last_accept_cycle                                          = -1;

  function new(virtual tb_txm_client_if vif, int client);
    this.vif    = vif;
    this.client = client;
  endfunction

  function void idle_outputs();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tdata  = '0;
    vif.tkeep  = '0;
    vif.tuser  = '0;
  endfunction

  function void flush();
    queue.delete();
    records.delete();
    pending     = 0;
    busy        = 0;
    committed   = 0;
    vif.pending = 1'b0;
    idle_outputs();
  endfunction

  function bit [7:0] keep_of(txm_frame fr, int beat, int beats_sent);
    int unsigned left = (beat * 8 < fr.len) ? fr.len - beat * 8 : 0;
    bit [7:0] mask = (left >= 8) ? 8'hFF : 8'((1 << left) - 1);
    if (fr.fault == FAULT_ZERO_LENGTH) return 8'h01;
    if (beat >= beats_sent - 1 && fr.fault == FAULT_KEEP) return (mask == 8'hFF) ? 8'h7F : 8'hFF;
    if (mask == 8'h00) return 8'hFF;
    return mask;
  endfunction

  task automatic run();
    txm_frame         fr;
    txm_record        rec;
    int               beats_sent;
    int               beat;
    int               hold_cycles;
    int               epoch;
    int               shown_beat;
    bit               first;
    bit        [63:0] word;
    @(negedge vif.clk);
    forever begin
      if (txm_env::ended) return;
      vif.pending = pending;
      if (queue.size() == 0) begin
        idle_outputs();
        @(negedge vif.clk);
        continue;
      end
      fr    = queue.pop_front();
      busy  = 1;
      epoch = txm_env::epoch;
      idle_outputs();
      if (!committed) repeat (fr.gap) @(negedge vif.clk);
      pending     = 1;
      vif.pending = 1'b1;
      if (!committed) ready_cycle = txm_env::cycle;
      if (!committed) begin
        // start_ok depends on the offer, so it is read once tvalid has settled.
        #0.1;
        while (!vif.start_ok && epoch == txm_env::epoch) begin
          @(negedge vif.clk);
          #0.1;
        end
        // The frame is committed in this cycle and offered in the next.
        if (!fr.immediate) @(negedge vif.clk);
      end
      committed  = 0;
      beats_sent = fr.beats();
      if (fr.fault == FAULT_EARLY_LAST && fr.fault_beat < beats_sent)
        beats_sent = fr.fault_beat + 1;
      if (fr.fault == FAULT_LATE_LAST) beats_sent += fr.fault_beat;
      rec             = new();
      rec.client      = client;
      rec.len         = (fr.fault == FAULT_ZERO_LENGTH) ? 0 : fr.len;
      rec.tsreq       = fr.tsreq;
      rec.tag         = fr.tag;
      rec.ready_cycle = ready_cycle;
      beat            = 0;
      first           = 1;
      hold_cycles     = 0;
      shown_beat      = -1;
      while (beat < beats_sent && epoch == txm_env::epoch) begin
        vif.pending = pending;
        if (fr.fault == FAULT_UNDERRUN && beat == fr.fault_beat && beat > 0 &&
            hold_cycles < fr.fault_cycles) begin
          vif.tvalid = 1'b0;
          if (vif.tready && rec.gap_beat < 0) rec.gap_beat = beat;
          hold_cycles++;
          @(negedge vif.clk);
          continue;
        end
        if (beat != shown_beat) begin
          for (int k = 0; k < 8; k++) begin
            word[k*8+:8] = (beat * 8 + k < fr.len) ? fr.octets[beat*8+k] : 8'($urandom);
          end
          vif.tdata  = word;
          vif.tkeep  = keep_of(fr, beat, beats_sent);
          vif.tlast  = (beat == beats_sent - 1);
          vif.tuser  = first ? {fr.tag, 1'b0, fr.tsreq, 14'(rec.len)} : $urandom;
          shown_beat = beat;
        end
        vif.tvalid = 1'b1;
        if (vif.tready) begin
          if (first) begin
            rec.accept_cycle  = txm_env::cycle;
            last_accept_cycle = txm_env::cycle;
            pending           = 0;
          end
          for (int k = 0; k < 8; k++) rec.beat_octets.push_back(word[k*8+:8]);
          rec.beat_keep.push_back(vif.tkeep);
          rec.beat_last.push_back(vif.tlast);
          first = 0;
          beat++;
          // Like the selector, commit the next frame in the cycle in which
          // this frame's tlast beat is taken.
          if (beat == beats_sent && queue.size() != 0 && queue[0].gap == 0) begin
            #0.1;
            committed = vif.start_ok;
            if (committed) begin
              vif.pending = 1'b1;
              ready_cycle = txm_env::cycle;
            end
          end
        end
        @(negedge vif.clk);
      end
      pending = 0;
      busy    = 0;
      if (epoch == txm_env::epoch) begin
        rec.last_cycle = txm_env::cycle - 1;
        rec.finish();
        records.push_back(rec);
      end
    end
  endtask
endclass

module tb_txm;

  `include "rx/jmm_wire_codes.svh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int EXP = 0;
  localparam int PRE = 1;
  localparam int DECIDE_TO_WIRE = 4;  // head decision to an /S/ in lane 4, one more for lane 0
  localparam int KCUT_MAX = 12;
  // Express wait targets per addFragSize, counted here from tas_exp_pending,
  // so the selector's latency is taken off.
  localparam int WAIT_TARGET[4] = '{31, 39, 47, 55};
  localparam int WAIT_BOUND[4] = '{
      WAIT_TARGET[0] - JMM_TAS_LAT,
      WAIT_TARGET[1] - JMM_TAS_LAT,
      WAIT_TARGET[2] - JMM_TAS_LAT,
      WAIT_TARGET[3] - JMM_TAS_LAT
  };
  localparam int HOLD_TARGET = 12 - JMM_TAS_LAT;
  // Uncuttable stretch F + 86 octets in cycles, per addFragSize
  localparam int WIRE_BOUND[4] = '{19, 27, 35, 43};

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.28 clk = ~clk;

  always @(posedge clk) txm_env::cycle <= txm_env::cycle + 1;

  // DUT
  tb_txm_client_if exp_if (clk);
  tb_txm_client_if pre_if (clk);

  logic        tas_exp_pending;
  logic        tas_hold;
  logic [ 1:0] csr_add_frag_size;
  logic [13:0] csr_max_frame_len;
  logic        vfy_pre_active;
  logic        vfy_send_verify;
  logic        vfy_send_respond;
  logic        txm_verify_sent;
  logic        txm_respond_sent;
  logic        rxm_local_fault;
  logic        rxm_remote_fault;
  logic        crc_exp_valid;
  logic        crc_exp_first;
  logic        crc_exp_last;
  logic [ 2:0] crc_exp_lane;
  logic [63:0] crc_exp_data;
  logic        crc_exp_done;
  logic [31:0] crc_exp_fcs;
  logic        crc_pre_valid;
  logic        crc_pre_first;
  logic        crc_pre_last;
  logic [ 2:0] crc_pre_lane;
  logic [63:0] crc_pre_data;
  logic        crc_pre_done;
  logic [31:0] crc_pre_fcs;
  logic [31:0] crc_pre_mcrc;
  logic [63:0] xgmii_txd;
  logic [ 7:0] xgmii_txc;
  logic        txm_ts_valid;
  logic [ 2:0] txm_ts_lane;
  logic [15:0] txm_ts_tag;
  logic [ 9:0] txm_events;

  jmm_txm u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tas_exp_tdata    (exp_if.tdata),
      .tas_exp_tkeep    (exp_if.tkeep),
      .tas_exp_tvalid   (exp_if.tvalid),
      .tas_exp_tlast    (exp_if.tlast),
      .tas_exp_tuser    (exp_if.tuser),
      .tas_exp_gap      (1'b0),
      .txm_exp_tready   (exp_if.tready),
      .txm_exp_start_ok (exp_if.start_ok),
      .tas_exp_pending  (tas_exp_pending),
      .tas_pre_tdata    (pre_if.tdata),
      .tas_pre_tkeep    (pre_if.tkeep),
      .tas_pre_tvalid   (pre_if.tvalid),
      .tas_pre_tlast    (pre_if.tlast),
      .tas_pre_tuser    (pre_if.tuser),
      .tas_pre_gap      (1'b0),
      .txm_pre_tready   (pre_if.tready),
      .txm_pre_start_ok (pre_if.start_ok),
      .tas_hold         (tas_hold),
      .csr_add_frag_size(csr_add_frag_size),
      .csr_max_frame_len(csr_max_frame_len),
      .vfy_pre_active   (vfy_pre_active),
      .vfy_send_verify  (vfy_send_verify),
      .vfy_send_respond (vfy_send_respond),
      .txm_verify_sent  (txm_verify_sent),
      .txm_respond_sent (txm_respond_sent),
      .rxm_local_fault  (rxm_local_fault),
      .rxm_remote_fault (rxm_remote_fault),
      .txm_crc_exp_valid(crc_exp_valid),
      .txm_crc_exp_first(crc_exp_first),
      .txm_crc_exp_last (crc_exp_last),
      .txm_crc_exp_lane (crc_exp_lane),
      .txm_crc_exp_data (crc_exp_data),
      .crc_exp_done     (crc_exp_done),
      .crc_exp_fcs      (crc_exp_fcs),
      .txm_crc_pre_valid(crc_pre_valid),
      .txm_crc_pre_first(crc_pre_first),
      .txm_crc_pre_last (crc_pre_last),
      .txm_crc_pre_lane (crc_pre_lane),
      .txm_crc_pre_data (crc_pre_data),
      .crc_pre_done     (crc_pre_done),
      .crc_pre_fcs      (crc_pre_fcs),
      .crc_pre_mcrc     (crc_pre_mcrc),
      .xgmii_txd        (xgmii_txd),
      .xgmii_txc        (xgmii_txc),
      .txm_ts_valid     (txm_ts_valid),
      .txm_ts_lane      (txm_ts_lane),
      .txm_ts_tag       (txm_ts_tag),
      .txm_events       (txm_events)
  );

  jmm_crc u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .exp_valid   (crc_exp_valid),
      .exp_first   (crc_exp_first),
      .exp_last    (crc_exp_last),
      .exp_lane    (crc_exp_lane),
      .exp_data    (crc_exp_data),
      .crc_exp_done(crc_exp_done),
      .crc_exp_fcs (crc_exp_fcs),
      .pre_valid   (crc_pre_valid),
      .pre_first   (crc_pre_first),
      .pre_last    (crc_pre_last),
      .pre_lane    (crc_pre_lane),
      .pre_data    (crc_pre_data),
      .crc_pre_done(crc_pre_done),
      .crc_pre_fcs (crc_pre_fcs),
      .crc_pre_mcrc(crc_pre_mcrc)
  );

  txm_driver exp_drv;
  txm_driver pre_drv;

  // Express pending follows the express driver: a frame is ready and its
  // first beat has not been taken.
  assign tas_exp_pending = exp_if.pending;

  // VERIFY REQUESTS
  // A request level drops in the cycle after its sent pulse.
  int verify_requests;
  int respond_requests;
  always @(posedge clk) begin
    if (txm_verify_sent) vfy_send_verify <= 1'b0;
    if (txm_respond_sent) vfy_send_respond <= 1'b0;
  end

  // PER-CYCLE HISTORY
  bit hold_at[int];
  bit pending_at[int];
  bit vfy_at[int];
  bit link_down_at[int];
  bit local_fault_at[int];
  bit pre_active_at[int];
  int afs_at[int];
  bit hold_target_at[int];  // express frame ready at a gate open after hold
  int hold_rises;
  bit hold_seen;
  always @(posedge clk) begin
    afs_at[txm_env::cycle] = int'(csr_add_frag_size);
    if (rst_n && tas_hold && !hold_seen) hold_rises++;
    hold_seen                      = rst_n && tas_hold;
    hold_at[txm_env::cycle]        = tas_hold;
    pending_at[txm_env::cycle]     = tas_exp_pending;
    vfy_at[txm_env::cycle]         = vfy_send_verify || vfy_send_respond;
    link_down_at[txm_env::cycle]   = rxm_local_fault || rxm_remote_fault;
    local_fault_at[txm_env::cycle] = rxm_local_fault;
    pre_active_at[txm_env::cycle]  = vfy_pre_active;
  end

  // EVENT AND TIMESTAMP COUNTS
  int event_count[10];
  int verify_sent_count;
  int respond_sent_count;
  int ts_cycle[$];
  int ts_lane[$];
  int ts_tag[$];
  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 10; i++) if (txm_events[i]) event_count[i]++;
      if (txm_verify_sent) verify_sent_count++;
      if (txm_respond_sent) respond_sent_count++;
      if (txm_ts_valid) begin
        ts_cycle.push_back(txm_env::cycle);
        ts_lane.push_back(int'(txm_ts_lane));
        ts_tag.push_back(int'(txm_ts_tag));
      end
    end
  end

  // XGMII DECODER
  txm_wire_frame wire_frames        [$];
  txm_wire_frame open_frame;
  longint        last_term_pos = -1;
  longint        earliest_pos = 0;
  int            dic = 0;
  bit            after_error;
  int            fault_set_left;
  int            rf_words;
  int            rf_missing;

  task automatic decode_word();
    longint       pos;
    bit     [7:0] octet;
    bit           ctrl;
    bit           term_seen = 0;
    bit           start_seen = 0;
    bit           all_idle = (xgmii_txc == 8'hFF) && (xgmii_txd == {8{WIRE_IDLE}});
    bit           rf_word = (xgmii_txc == 8'h11) && (xgmii_txd == 64'h0200009C_0200009C);
    bit           open_at_start = (open_frame != null);
    int           cyc = txm_env::cycle;
    if (rf_word) begin
      rf_words++;
      if (open_at_start) txm_env::fail("remote fault word inside a frame");
      if (!(local_fault_at.exists(cyc - 2) && local_fault_at[cyc-2]))
        txm_env::fail($sformatf("remote fault word at cycle %0d without local fault", cyc));
      return;
    end
    if (all_idle && !open_at_start && local_fault_at.exists(
            cyc - 2
        ) && local_fault_at[cyc-2] && local_fault_at.exists(
            cyc - 1
        ) && local_fault_at[cyc-1] && !after_error) begin
      rf_missing++;
      txm_env::fail($sformatf("idle word at cycle %0d during local fault", cyc));
    end
    for (int lane = 0; lane < 8; lane++) begin
      octet = xgmii_txd[lane*8+:8];
      ctrl  = xgmii_txc[lane];
      pos   = longint'(cyc) * 8 + longint'(lane);
      if (open_frame == null) begin
        if (!ctrl) txm_env::fail($sformatf("data octet outside a frame at cycle %0d", cyc));
        else if (octet == WIRE_START) begin
          if (lane != 0 && lane != 4) txm_env::fail($sformatf("/S/ in lane %0d", lane));
          if (term_seen) txm_env::fail("/S/ in the word of the previous /T/");
          open_frame             = new();
          open_frame.start_cycle = cyc;
          open_frame.start_lane  = lane;
          open_frame.start_pos   = pos;
          open_frame.gap         = (last_term_pos < 0) ? -1 : int'(pos - last_term_pos);
          if (last_term_pos >= 0) begin
            if (pos < earliest_pos)
              txm_env::fail($sformatf("/S/ at %0d before the gap rule allows %0d", pos, earliest_pos
                            ));
            if (pos != (earliest_pos + 3) / 4 * 4 && lane != 0)
              txm_env::fail($sformatf("late /S/ in lane %0d at cycle %0d", lane, cyc));
            if (open_frame.gap < 9) txm_env::fail($sformatf("gap %0d", open_frame.gap));
          end
          start_seen = 1;
        end else if (octet != WIRE_IDLE) begin
          txm_env::fail($sformatf("control 0x%02x between frames at cycle %0d", octet, cyc));
        end
      end else if (after_error) begin
        if (!(ctrl && octet == WIRE_TERM)) txm_env::fail("/E/ not followed by /T/");
        after_error = 0;
        finish_frame(pos, cyc);
        term_seen = 1;
      end else begin
        int p = int'(pos - open_frame.start_pos);
        if (!ctrl) begin
          if (p >= 1 && p <= 5 && octet != WIRE_PREAMBLE)
            txm_env::fail($sformatf("preamble octet %0d is 0x%02x", p, octet));
          if (p == 6) open_frame.header6 = octet;
          if (p == 7) begin
            open_frame.smd       = octet;
            open_frame.smd_cycle = cyc;
            open_frame.smd_lane  = lane;
          end
          if (p >= 8) open_frame.octets.push_back(octet);
        end else if (octet == WIRE_TERM) begin
          if (p < 8) txm_env::fail("/T/ inside the header");
          finish_frame(pos, cyc);
          term_seen = 1;
        end else if (octet == WIRE_ERROR) begin
          open_frame.error_end = 1;
          after_error = 1;
        end else begin
          txm_env::fail($sformatf("control 0x%02x inside a frame at cycle %0d", octet, cyc));
        end
      end
      if (term_seen && open_frame == null && !start_seen && lane > 0) begin
        if (!(ctrl && (octet == WIRE_IDLE || octet == WIRE_TERM)))
          txm_env::fail("a lane after /T/ is not idle");
      end
    end
  endtask

  task automatic finish_frame(longint pos, int cyc);
    int residue;
    open_frame.term_pos   = pos;
    open_frame.term_cycle = cyc;
    wire_frames.push_back(open_frame);
    open_frame    = null;
    last_term_pos = pos;
    residue       = int'((pos + 12) % 4);
    if (residue == 0) begin
      earliest_pos = pos + 12;
    end else if (dic + residue <= 3) begin
      earliest_pos = pos + 12 - longint'(residue);
      dic += residue;
    end else begin
      earliest_pos = pos + 16 - longint'(residue);
      dic -= 4 - residue;
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      if (xgmii_txc != 8'hFF || xgmii_txd != {8{WIRE_IDLE}})
        txm_env::fail("XGMII not idle in reset");
      if (exp_if.tready || pre_if.tready) txm_env::fail("tready in reset");
    end else begin
      decode_word();
    end
  end

  // SCOREBOARD
  int dropped_count[2];
  int dropped_paused;
  int link_rise[$];
  int link_fall[$];

  function automatic bit droppable(txm_record rec);
    foreach (link_rise[i]) begin
      int fall = (i < link_fall.size()) ? link_fall[i] : txm_env::cycle;
      if (rec.accept_cycle <= fall + 8 && rec.last_cycle >= link_rise[i] - 2000) return 1;
    end
    return 0;
  endfunction

  function automatic bit frame_matches(txm_record rec, txm_wire_frame wf);
    int data_len;
    if (!rec.complete) return 0;
    if ((rec.outcome != OUTCOME_GOOD) != wf.error_end) return 0;
    data_len = wf.error_end ? wf.octets.size() : wf.octets.size() - 4;
    if (data_len != rec.expect_octets.size()) return 0;
    for (int i = 0; i < data_len; i++) if (wf.octets[i] != rec.expect_octets[i]) return 0;
    return 1;
  endfunction

  // Returns the index of the matching record, skipping only droppable ones.
  function automatic int find_match(txm_driver drv, int from, txm_wire_frame wf);
    for (int j = from; j < drv.records.size(); j++) begin
      if (frame_matches(drv.records[j], wf)) return j;
      if (!droppable(drv.records[j])) return -1;
    end
    return -1;
  endfunction

  int exp_next;
  int pre_next;
  int frame_count_expect;
  int last_s_decide;
  int latency_min[2];
  int idle_latency[2] = '{-1, -1};  // per client
  int latency_max[2];
  int wire_good[2];
  int wire_error[2];
  int wire_underrun[2];
  int verify_frames;
  int respond_frames;
  int frag_mpackets;
  int max_continuations;
  int cut_count;
  int cut_checked_words;
  bit kcut_consistent[KCUT_MAX+1];
  int wait_worst[4];
  int wait_count[4];
  int hold_target_worst;
  int hold_target_count;
  bit exp_held_at[int];
  txm_pre_reassembly pre_frames[$];

  // Express frame waiting in a cycle, as the merge sees it: announced as
  // pending, or first beat taken and its header not yet decided.
  function automatic bit express_waiting(int c);
    return (pending_at.exists(c) && pending_at[c]) || exp_held_at.exists(c);
  endfunction

  function automatic bit link_quiet(int first_cycle, int last_cycle);
    for (int c = first_cycle; c <= last_cycle; c++)
    if (link_down_at.exists(c) && link_down_at[c]) return 0;
    return 1;
  endfunction

  function automatic int header_decide(txm_wire_frame wf);
    return wf.start_cycle - DECIDE_TO_WIRE - ((wf.start_lane == 0) ? 1 : 0);
  endfunction

  function automatic int smd_index(bit [7:0] octet, bit [7:0] table_values[4]);
    foreach (table_values[i]) if (table_values[i] == octet) return i;
    return -1;
  endfunction

  // Match one whole frame (an SMD-E frame or a reassembled preemptable
  // frame) against the client records. Returns the record or null.
  function automatic txm_record match_frame(txm_wire_frame wf, int w);
    byte unsigned zeros[$];
    int decide = header_decide(wf);
    for (int i = 0; i < 60; i++) zeros.push_back(8'h00);
    if (!wf.error_end) begin
      byte unsigned data                 [$];
      int unsigned  fcs;
      int           n = wf.octets.size();
      if (n < 64) begin
        txm_env::fail($sformatf("frame at cycle %0d has %0d octets", wf.start_cycle, n));
        return null;
      end
      for (int i = 0; i < n - 4; i++) data.push_back(wf.octets[i]);
      fcs = {wf.octets[n-1], wf.octets[n-2], wf.octets[n-3], wf.octets[n-4]};
      if (txm_env::crc32(data) != fcs)
        txm_env::fail($sformatf("FCS mismatch in frame at cycle %0d", wf.start_cycle));
    end
    if (link_down_at.exists(decide - 1) && link_down_at[decide-1])
      txm_env::fail($sformatf("frame started at cycle %0d while the link was down", wf.start_cycle
                    ));
    begin
      // An SMD-S frame is preemptable, and an SMD-E frame is express while
      // preemption is active.
      bit        smd_start = wf.smd inside {WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3};
      bit        smd_pre_e = pre_active_at.exists(decide) && !pre_active_at[decide];
      int        je = smd_start ? -1 : find_match(exp_drv, exp_next, wf);
      int        jp = (!smd_start && !smd_pre_e) ? -1 : find_match(pre_drv, pre_next, wf);
      txm_record rec;
      int        latency;
      int        client;
      if (je < 0 && jp < 0) begin
        txm_env::fail($sformatf(
                      "frame at cycle %0d (%0d octets, error %0d) matches no record",
                      wf.start_cycle,
                      wf.octets.size(),
                      wf.error_end
                      ));
        return null;
      end
      client = (je >= 0) ? EXP : PRE;
      if (client == EXP) begin
        dropped_count[EXP] += je - exp_next;
        exp_next = je + 1;
        rec = exp_drv.records[je];
      end else begin
        dropped_count[PRE] += jp - pre_next;
        pre_next = jp + 1;
        rec = pre_drv.records[jp];
      end
      rec.matched = 1;
      wf.client   = client;
      case (rec.outcome)
        OUTCOME_GOOD: wire_good[client]++;
        OUTCOME_UNDERRUN: wire_underrun[client]++;
        default: wire_error[client]++;
      endcase

      // SMD and frame count
      if (client == EXP || !pre_active_at[decide]) begin
        if (wf.smd != WIRE_SMD_E)
          txm_env::fail($sformatf(
                        "SMD 0x%02x where SMD-E is due at cycle %0d", wf.smd, wf.start_cycle));
        if (client == PRE) wf.uncuttable = 1;
      end else begin
        bit [7:0] smd_s[4] = '{WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3};
        foreach (link_fall[f])
        if (link_fall[f] > last_s_decide && link_fall[f] < decide) frame_count_expect = 0;
        if (wf.smd != smd_s[frame_count_expect%4])
          txm_env::fail($sformatf(
                        "SMD 0x%02x where SMD-S%0d is due at cycle %0d",
                        wf.smd,
                        frame_count_expect % 4,
                        wf.start_cycle
                        ));
        frame_count_expect++;
        last_s_decide = decide;
      end

      // Preemptable frames wait for hold and express
      if (client == PRE && (hold_at[decide] || express_waiting(decide)))
        txm_env::fail($sformatf(
                      "preemptable frame started at cycle %0d under hold or wait", wf.start_cycle));

      // Start latency from the first beat taken
      latency = wf.start_cycle - rec.accept_cycle;
      if (latency < latency_min[client]) latency_min[client] = latency;
      if (client == EXP || quiet_between(rec.accept_cycle, wf.start_cycle, w)) begin
        if (latency > latency_max[client]) latency_max[client] = latency;
        // On an idle link each client's latency is one constant.
        if (wf.gap < 0 || wf.gap > 24) begin
          if (idle_latency[client] < 0) idle_latency[client] = latency;
          else if (latency != idle_latency[client])
            txm_env::fail($sformatf(
                          "idle-link latency %0d at cycle %0d, earlier %0d",
                          latency,
                          wf.start_cycle,
                          idle_latency[client]
                          ));
        end
        if (latency > 6)
          txm_env::fail($sformatf(
                        "client %0d frame taken at cycle %0d started %0d cycles later",
                        client,
                        rec.accept_cycle,
                        latency
                        ));
      end

      // Timestamp
      if (client == EXP && rec.tsreq) begin
        bit found = 0;
        foreach (ts_cycle[t]) begin
          if (ts_cycle[t] == wf.smd_cycle && ts_lane[t] == wf.smd_lane && ts_tag[t] == int'(rec.tag))
            found = 1;
        end
        if (!found)
          txm_env::fail($sformatf(
                        "no timestamp for frame at cycle %0d (SMD cycle %0d lane %0d tag %h)",
                        wf.start_cycle,
                        wf.smd_cycle,
                        wf.smd_lane,
                        rec.tag
                        ));
      end
      return rec;
    end
  endfunction

  // Close a reassembled frame: a whole-frame copy of its first mPacket with
  // all data octets goes to the matcher.
  function automatic void close_pre_frame(txm_pre_reassembly pf, txm_wire_frame last,
                                          byte unsigned crc_field[$]);
    txm_wire_frame first = wire_frames[pf.first_index];
    txm_wire_frame whole = new();
    whole.start_cycle = first.start_cycle;
    whole.start_lane  = first.start_lane;
    whole.start_pos   = first.start_pos;
    whole.term_pos    = last.term_pos;
    whole.term_cycle  = last.term_cycle;
    whole.smd_cycle   = first.smd_cycle;
    whole.smd_lane    = first.smd_lane;
    whole.smd         = first.smd;
    whole.header6     = first.header6;
    whole.gap         = first.gap;
    whole.error_end   = last.error_end;
    whole.octets      = pf.data;
    foreach (crc_field[i]) whole.octets.push_back(crc_field[i]);
    pf.rec = match_frame(whole, pf.first_index);
    foreach (pf.mpackets[i]) wire_frames[pf.mpackets[i]].client = PRE;
    if (pf.continuations > max_continuations) max_continuations = pf.continuations;
    pre_frames.push_back(pf);
  endfunction

  // Pass 1: classify every mPacket, reassemble preemptable frames and match
  // whole frames against the records.
  function automatic void reassemble();
    byte unsigned zeros[$];
    int unsigned verify_mcrc;
    txm_pre_reassembly open_pre = null;
    bit [7:0] smd_s[4] = '{WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3};
    bit [7:0] smd_c[4] = '{WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3};
    bit [7:0] frag_octet[4] = '{WIRE_FRAG_0, WIRE_FRAG_1, WIRE_FRAG_2, WIRE_FRAG_3};
    for (int i = 0; i < 60; i++) zeros.push_back(8'h00);
    verify_mcrc = txm_env::crc32(zeros) ^ 32'hFFFF_0000;
    foreach (wire_frames[w]) begin
      txm_wire_frame wf = wire_frames[w];
      int decide = header_decide(wf);
      int s_index = smd_index(wf.smd, smd_s);
      int c_index = smd_index(wf.header6, smd_c);
      if (wf.header6 != WIRE_PREAMBLE && c_index < 0) begin
        txm_env::fail($sformatf("header octet 6 is 0x%02x at cycle %0d", wf.header6, wf.start_cycle
                      ));
        return;
      end

      // Verify and respond
      if (c_index < 0 && (wf.smd == WIRE_SMD_V || wf.smd == WIRE_SMD_R)) begin
        byte unsigned data                 [$];
        int unsigned  field;
        int           n = wf.octets.size();
        for (int i = 0; i < n - 4; i++) data.push_back(wf.octets[i]);
        field = (n >= 4) ? {wf.octets[n-1], wf.octets[n-2], wf.octets[n-3], wf.octets[n-4]} : 0;
        if (wf.error_end || n != 64 || data != zeros || field != verify_mcrc)
          txm_env::fail($sformatf("bad SMD 0x%02x mPacket at cycle %0d", wf.smd, wf.start_cycle));
        if (wf.smd == WIRE_SMD_V) verify_frames++;
        else respond_frames++;
        if (hold_at[decide] || express_waiting(decide))
          txm_env::fail($sformatf(
                        "mPacket started at cycle %0d under hold or express wait", wf.start_cycle));
        if (open_pre != null)
          txm_env::fail(
              $sformatf(
              "SMD 0x%02x mPacket at cycle %0d while a frame is paused", wf.smd, wf.start_cycle));
        continue;
      end

      // Express frames and preemptable frames sent with SMD-E
      if (c_index < 0 && s_index < 0) begin
        if (wf.smd != WIRE_SMD_E) begin
          txm_env::fail($sformatf("SMD 0x%02x at cycle %0d", wf.smd, wf.start_cycle));
          return;
        end
        void'(match_frame(wf, w));
        if (txm_env::ended) return;
        if (wf.client == EXP) begin
          for (int c = exp_drv.records[exp_next-1].accept_cycle; c <= decide; c++)
          exp_held_at[c] = 1;
        end else if (open_pre != null) begin
          txm_env::fail(
              $sformatf(
              "SMD-E preemptable frame at cycle %0d while a frame is paused", wf.start_cycle));
        end
        continue;
      end

      // First mPacket or continuation
      if (s_index >= 0 || c_index >= 0) begin
        byte unsigned field                               [$];
        int           n = wf.octets.size();
        int           data_len = wf.error_end ? n : n - 4;
        if (c_index >= 0) begin
          int frag = smd_index(wf.smd, frag_octet);
          if (open_pre == null) begin
            txm_env::fail($sformatf("continuation at cycle %0d with no frame open", wf.start_cycle
                          ));
            return;
          end
          if (c_index != open_pre.frame_count)
            txm_env::fail($sformatf(
                          "SMD-C%0d at cycle %0d for frame count %0d",
                          c_index,
                          wf.start_cycle,
                          open_pre.frame_count
                          ));
          if (frag != open_pre.continuations % 4)
            txm_env::fail($sformatf(
                          "fragment count octet 0x%02x at cycle %0d, count %0d due",
                          wf.smd,
                          wf.start_cycle,
                          open_pre.continuations % 4
                          ));
          if (hold_at[decide] || express_waiting(decide))
            txm_env::fail(
                $sformatf(
                "continuation started at cycle %0d under hold or express wait", wf.start_cycle));
          open_pre.continuations++;
        end else begin
          if (open_pre != null) begin
            // Only a link fault may leave a paused frame behind.
            txm_wire_frame last = wire_frames[open_pre.mpackets[$]];
            if (link_quiet(last.term_cycle, wf.start_cycle)) begin
              txm_env::fail($sformatf("SMD-S at cycle %0d while a frame is paused", wf.start_cycle
                            ));
              return;
            end
            dropped_paused++;
          end
          open_pre             = new();
          open_pre.first_index = w;
          open_pre.frame_count = s_index;
        end
        if (n < 4 && !wf.error_end) begin
          txm_env::fail($sformatf("mPacket at cycle %0d has %0d octets", wf.start_cycle, n));
          return;
        end
        open_pre.mpackets.push_back(w);
        for (int i = 0; i < data_len; i++) open_pre.data.push_back(wf.octets[i]);
        for (int i = data_len; i < n; i++) field.push_back(wf.octets[i]);
        if (!wf.error_end) begin
          int unsigned value = {field[3], field[2], field[1], field[0]};
          int unsigned fcs = txm_env::crc32(open_pre.data);
          if (value == (fcs ^ 32'hFFFF_0000)) begin
            wf.mcrc_end = 1;
            frag_mpackets++;
            if (data_len % 8 != 0)
              txm_env::fail($sformatf(
                            "mPacket at cycle %0d with %0d data octets ends in an mCRC",
                            wf.start_cycle,
                            data_len
                            ));
            continue;
          end
          if (value != fcs)
            txm_env::fail($sformatf(
                          "CRC field %08x of mPacket at cycle %0d (%0d data octets, %0d so far) is neither FCS %08x nor mCRC",
                          value,
                          wf.start_cycle,
                          data_len,
                          open_pre.data.size(),
                          fcs
                          ));
        end
        close_pre_frame(open_pre, wf, field);
        open_pre = null;
        if (txm_env::ended) return;
      end
    end
    if (open_pre != null) begin
      txm_wire_frame last = wire_frames[open_pre.mpackets[$]];
      if (link_quiet(last.term_cycle, txm_env::cycle))
        txm_env::fail($sformatf("frame paused at cycle %0d never resumed", last.term_cycle));
      else dropped_paused++;
    end
  endfunction

  // Pass 2: fragment sizes, remainders, the cut decision against K_cut, and
  // the express wait.
  function automatic void check_cuts(txm_pre_reassembly pf);
    txm_wire_frame first = wire_frames[pf.first_index];
    int afs = afs_at[header_decide(first)];
    int min_frag = 64 * (1 + afs);
    int limit;
    int frame_len;
    int sent_before = 0;
    if (pf.rec == null) return;
    limit = ((pf.rec.max_frame_len - 4) / 8) * 8;
    frame_len = (pf.rec.len + 4 > pf.rec.max_frame_len) ? limit :
        (pf.rec.len < 60) ? 60 : int'(pf.rec.len);
    foreach (pf.mpackets[i]) begin
      txm_wire_frame mp = wire_frames[pf.mpackets[i]];
      bit final_mpacket = (i == pf.mpackets.size() - 1);
      int data_len = mp.error_end ? mp.octets.size() : mp.octets.size() - 4;
      mp.afs = afs;
      if (!final_mpacket) begin
        cut_count++;
        if (data_len < min_frag)
          txm_env::fail($sformatf(
                        "fragment at cycle %0d has %0d data octets, minimum %0d",
                        mp.start_cycle,
                        data_len,
                        min_frag
                        ));
        if (frame_len - (sent_before + data_len) < 60)
          txm_env::fail($sformatf(
                        "cut at cycle %0d leaves %0d octets",
                        mp.start_cycle,
                        frame_len - (sent_before + data_len)
                        ));
      end
      for (int word = 0; 8 * (word + 1) <= data_len; word++) begin
        int sent = 8 * (word + 1);
        bit allowed = (sent >= min_frag) && (frame_len - (sent_before + sent) >= 60);
        bit cut_here = !final_mpacket && (sent == data_len);
        int last_cycle = int'((mp.start_pos + 8 + longint'(sent) - 1) / 8);
        if (cut_here && !allowed)
          txm_env::fail(
              $sformatf(
              "cut after word %0d of mPacket at cycle %0d is not allowed", word, mp.start_cycle));
        if (!allowed || !link_quiet(last_cycle - KCUT_MAX - 4, last_cycle)) continue;
        cut_checked_words++;
        for (int k = 1; k <= KCUT_MAX; k++) begin
          int c = last_cycle - k;
          bit request = hold_at[c] || express_waiting(c);
          if (request != cut_here) kcut_consistent[k] = 0;
        end
      end
      sent_before += data_len;
    end
  endfunction

  // Wait of each express frame from the later of its pending rise and the
  // cycle after the previous express /T/ to its /S/.
  function automatic void check_express_waits();
    int prev_term = -1;
    int prev_pre_afs = 0;
    int wf_index = 0;
    foreach (wire_frames[w]) begin
      txm_wire_frame wf = wire_frames[w];
      if (wf.client == PRE && !wf.uncuttable) prev_pre_afs = wf.afs;
      if (wf.client != EXP) continue;
      begin
        txm_record rec;
        int start;
        int wait_cycles;
        int afs;
        bit exempt = 0;
        // Records of express frames on the wire, in order. A frame dropped
        // after the previous one moves instant (b) to its tlast beat.
        while (wf_index < exp_drv.records.size() && !exp_drv.records[wf_index].matched) begin
          prev_term = exp_drv.records[wf_index].last_cycle;
          wf_index++;
        end
        rec = exp_drv.records[wf_index];
        wf_index++;
        start = (rec.ready_cycle > prev_term) ? rec.ready_cycle : prev_term + 1;
        prev_term = wf.term_cycle;
        wait_cycles = wf.start_cycle - start;
        afs = afs_at[start];
        if (prev_pre_afs > afs) afs = prev_pre_afs;
        if (!link_quiet(start - 4, wf.start_cycle)) exempt = 1;
        foreach (wire_frames[u])
        if (wire_frames[u].uncuttable && wire_frames[u].term_cycle >= start &&
            wire_frames[u].start_cycle <= wf.start_cycle)
          exempt = 1;
        if (exempt) continue;
        wait_count[afs]++;
        if (wait_cycles > wait_worst[afs]) wait_worst[afs] = wait_cycles;
        if (wait_cycles > WAIT_BOUND[afs])
          txm_env::fail($sformatf(
                        "express frame ready at cycle %0d waited %0d cycles, bound %0d (afs %0d)",
                        start,
                        wait_cycles,
                        WAIT_BOUND[afs],
                        afs
                        ));
        if (hold_target_at.exists(start)) begin
          hold_target_count++;
          if (wait_cycles > hold_target_worst) hold_target_worst = wait_cycles;
          if (wait_cycles > HOLD_TARGET)
            txm_env::fail(
                $sformatf(
                "express frame at gate open cycle %0d started after %0d cycles", start, wait_cycles
                ));
        end
      end
    end
  endfunction

  function automatic void check_wire_frames();
    reassemble();
    if (txm_env::ended) return;
    foreach (pre_frames[i]) check_cuts(pre_frames[i]);
    if (txm_env::ended) return;
    check_express_waits();
  endfunction

  // No hold, express wait, verify request or other start between the first
  // beat and the /S/ of a preemptable frame.
  function automatic bit quiet_between(int first_cycle, int start_cycle, int index);
    if (index > 0 && wire_frames[index-1].start_cycle > first_cycle) return 0;
    for (int c = first_cycle - 2; c <= start_cycle; c++) begin
      if (hold_at.exists(c) && (hold_at[c] || pending_at[c] || vfy_at[c] || link_down_at[c]))
        return 0;
    end
    return 1;
  endfunction

  function automatic void final_checks();
    int expected_ts = 0;
    check_wire_frames();
    if (txm_env::ended) return;
    foreach (exp_drv.records[i]) begin
      if (i >= exp_next && !droppable(exp_drv.records[i])) begin
        txm_env::fail($sformatf(
                      "express frame taken at cycle %0d never sent", exp_drv.records[i].accept_cycle
                      ));
        return;
      end
    end
    foreach (pre_drv.records[i]) begin
      if (i >= pre_next && !droppable(pre_drv.records[i])) begin
        txm_env::fail(
            $sformatf(
            "preemptable frame taken at cycle %0d never sent", pre_drv.records[i].accept_cycle));
        return;
      end
    end
    dropped_count[EXP] += exp_drv.records.size() - exp_next;
    dropped_count[PRE] += pre_drv.records.size() - pre_next;
    if (event_count[JMM_TXEV_EXP_FRAME] != wire_good[EXP] ||
        event_count[JMM_TXEV_PRE_FRAME] != wire_good[PRE] ||
        event_count[JMM_TXEV_EXP_ERROR] != wire_error[EXP] ||
        event_count[JMM_TXEV_PRE_ERROR] != wire_error[PRE] ||
        event_count[JMM_TXEV_EXP_UNDERRUN] != wire_underrun[EXP] ||
        event_count[JMM_TXEV_PRE_UNDERRUN] != wire_underrun[PRE])
      txm_env::fail($sformatf(
                    "events %p against wire good %p error %p underrun %p",
                    event_count,
                    wire_good,
                    wire_error,
                    wire_underrun
                    ));
    if (event_count[JMM_TXEV_EXP_DROP] != dropped_count[EXP] ||
        event_count[JMM_TXEV_PRE_DROP] != dropped_count[PRE])
      txm_env::fail($sformatf(
                    "drop events %0d %0d against missing frames %0d %0d",
                    event_count[JMM_TXEV_EXP_DROP],
                    event_count[JMM_TXEV_PRE_DROP],
                    dropped_count[EXP],
                    dropped_count[PRE]
                    ));
    if (event_count[JMM_TXEV_FRAG] != frag_mpackets)
      txm_env::fail(
          $sformatf(
          "%0d fragment events against %0d mCRC mPackets", event_count[JMM_TXEV_FRAG], frag_mpackets
          ));
    if (event_count[JMM_TXEV_HOLD] != hold_rises)
      txm_env::fail($sformatf(
                    "%0d hold events against %0d hold rises", event_count[JMM_TXEV_HOLD], hold_rises
                    ));
    if (verify_sent_count != verify_frames || respond_sent_count != respond_frames)
      txm_env::fail($sformatf(
                    "verify pulses %0d/%0d against mPackets %0d/%0d",
                    verify_sent_count,
                    respond_sent_count,
                    verify_frames,
                    respond_frames
                    ));
    if (verify_frames != verify_requests || respond_frames != respond_requests)
      txm_env::fail($sformatf(
                    "verify mPackets %0d/%0d against requests %0d/%0d",
                    verify_frames,
                    respond_frames,
                    verify_requests,
                    respond_requests
                    ));
    foreach (exp_drv.records[i])
    if (exp_drv.records[i].matched && exp_drv.records[i].tsreq) expected_ts++;
    if (ts_cycle.size() != expected_ts)
      txm_env::fail($sformatf("%0d timestamps against %0d requests", ts_cycle.size(), expected_ts));
  endfunction

  function automatic string kcut_text();
    string text = "";
    for (int k = 1; k <= KCUT_MAX; k++) if (kcut_consistent[k]) text = {text, $sformatf(" %0d", k)};
    return (text == "") ? " none" : text;
  endfunction

  // Results that the preemption tests must reach
  function automatic void check_preemption(string name);
    int consistent = 0;
    for (int k = 1; k <= KCUT_MAX; k++) consistent += kcut_consistent[k];
    if (cut_checked_words != 0 && consistent == 0)
      txm_env::fail("the cuts agree with no single decision lead K_cut");
    if (name inside {"preempt_random", "preempt_edge"} && consistent != 1)
      txm_env::fail($sformatf("K_cut not measured to one value:%s", kcut_text()));
    if (name inside {"preempt_random", "preempt_edge", "frag_wrap", "hold_cut"} && cut_count == 0)
      txm_env::fail("no frame was cut");
    if (name == "frag_wrap" && max_continuations < 5)
      txm_env::fail($sformatf("fragment count did not wrap, %0d continuations", max_continuations));
    if (name == "preempt_edge") edge_coverage();
    if (name == "hold_cut" && hold_target_count == 0)
      txm_env::fail("no express frame measured at gate open");
    if (name == "link_pause" && dropped_paused != 1)
      txm_env::fail($sformatf("%0d paused frames dropped at link down, 1 expected", dropped_paused
                    ));
  endfunction

  // STIMULUS HELPERS
  function automatic txm_frame make_frame(int unsigned min_len, int unsigned max_len,
                                          int unsigned max_gap);
    txm_frame fr = new();
    fr.min_len = min_len;
    fr.max_len = max_len;
    fr.max_gap = max_gap;
    if (fr.randomize() == 0) txm_env::fail("frame randomization failed");
    return fr;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_drained(int limit);
    int quiet = 0;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (exp_drv.queue.size() == 0 && pre_drv.queue.size() == 0 && !exp_drv.busy &&
          !pre_drv.busy && open_frame == null && !vfy_send_verify && !vfy_send_respond)
        quiet++;
      else quiet = 0;
      if (quiet > 40) return;
    end
    txm_env::fail("traffic did not drain");
  endtask

  task automatic apply_reset();
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    txm_env::epoch++;
    exp_drv.flush();
    pre_drv.flush();
    open_frame    = null;
    after_error   = 0;
    last_term_pos = -1;
    dic           = 0;
    wait_cycles(4);
    @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  task automatic clear_scoreboard();
    wire_frames.delete();
    exp_drv.records.delete();
    pre_drv.records.delete();
    ts_cycle.delete();
    ts_lane.delete();
    ts_tag.delete();
    foreach (event_count[i]) event_count[i] = 0;
    verify_sent_count  = 0;
    respond_sent_count = 0;
    verify_frames      = 0;
    respond_frames     = 0;
    verify_requests    = 0;
    respond_requests   = 0;
    exp_next           = 0;
    pre_next           = 0;
    dropped_count      = '{0, 0};
    wire_good          = '{0, 0};
    wire_error         = '{0, 0};
    wire_underrun      = '{0, 0};
    frame_count_expect = 0;
    last_s_decide      = 0;
    frag_mpackets      = 0;
    dropped_paused     = 0;
    hold_rises         = 0;
    exp_held_at.delete();
    pre_frames.delete();
    link_rise.delete();
    link_fall.delete();
  endtask

  task automatic set_link(bit local_fault, bit remote_fault);
    bit was_down = rxm_local_fault || rxm_remote_fault;
    bit down = local_fault || remote_fault;
    rxm_local_fault  = local_fault;
    rxm_remote_fault = remote_fault;
    if (down && !was_down) link_rise.push_back(txm_env::cycle);
    if (!down && was_down) link_fall.push_back(txm_env::cycle);
  endtask

  // Wire goodput of a run of back-to-back frames
  function automatic real goodput(int first, int count, int unsigned data_len);
    longint span = wire_frames[first+count].start_pos - wire_frames[first].start_pos;
    return real'(count) * real'(data_len) / real'(span);
  endfunction

  // TESTS
  task automatic test_end_lanes();
    for (int unsigned len = 1; len <= 90; len++) begin
      txm_frame fr = make_frame(len, len, 3);
      exp_drv.queue.push_back(fr);
      fr = make_frame(len + 60, len + 60, 3);
      pre_drv.queue.push_back(fr);
    end
    wait_drained(20000);
  endtask

  task automatic run_back_to_back(int client, int unsigned data_len, int count);
    int  first;
    real measured;
    real expected;
    first = wire_frames.size();
    for (int i = 0; i < count + 2; i++) begin
      txm_frame fr = make_frame(data_len, data_len, 0);
      fr.gap = 0;
      if (client == EXP) exp_drv.queue.push_back(fr);
      else pre_drv.queue.push_back(fr);
    end
    wait_drained(count * (data_len / 8 + 8) + 2000);
    measured = goodput(first + 1, count, data_len);
    expected = (data_len >= 60) ? real'(data_len) / real'(data_len + 24) : real'(data_len) / 84.0;
    $display("back-to-back client %0d D=%0d goodput %f expected %f", client, data_len, measured,
             expected);
    if (measured < expected * 0.995 || measured > expected * 1.005)
      txm_env::fail($sformatf("goodput %f for D=%0d against %f", measured, data_len, expected));
  endtask

  task automatic test_back_to_back();
    int unsigned sizes[] = '{60, 61, 62, 63, 64, 65, 66, 67, 68, 100, 127, 1514};
    foreach (sizes[i]) begin
      run_back_to_back(EXP, sizes[i], 60);
      run_back_to_back(PRE, sizes[i], 60);
    end
    run_back_to_back(EXP, 30, 60);
  endtask

  task automatic test_interleave();
    int first = wire_frames.size();
    int count = 200;
    longint span;
    longint octets = 0;
    real measured;
    real expected;
    for (int i = 0; i < count / 2 + 2; i++) begin
      txm_frame fr = make_frame(64, 200, 0);
      fr.gap = 0;
      exp_drv.queue.push_back(fr);
      fr = make_frame(64, 200, 0);
      fr.gap = 0;
      pre_drv.queue.push_back(fr);
    end
    wait_drained(20000);
    span = wire_frames[first+count+1].start_pos - wire_frames[first+1].start_pos;
    for (int i = first + 1; i <= first + count; i++)
      octets += longint'(wire_frames[i].octets.size()) - 4;
    measured = real'(octets) / real'(span);
    expected = real'(octets) / real'(octets + 24 * count);
    $display("interleave goodput %f expected %f", measured, expected);
    if (measured < expected * 0.995 || measured > expected * 1.005)
      txm_env::fail($sformatf("interleaved goodput %f against %f", measured, expected));
  endtask

  // Single-beat frames committed as soon as start_ok allows, so the next
  // commit can fall in the cycle in which the previous frame is offered.
  task automatic test_short_burst();
    for (int i = 0; i < 80; i++) begin
      txm_frame fr = make_frame(1, 8, 0);
      exp_drv.queue.push_back(fr);
      fr = make_frame(1, 8, 0);
      pre_drv.queue.push_back(fr);
    end
    wait_drained(20000);
  endtask

  task automatic test_underrun();
    for (int i = 0; i < 40; i++) begin
      txm_frame fr = make_frame(9, 400, 6);
      fr.fault        = FAULT_UNDERRUN;
      fr.fault_beat   = 1 + $urandom_range(0, fr.beats() - 1);
      fr.fault_cycles = $urandom_range(1, 4);
      if (i % 2 == 0) exp_drv.queue.push_back(fr);
      else pre_drv.queue.push_back(fr);
      exp_drv.queue.push_back(make_frame(1, 200, 4));
    end
    wait_drained(40000);
  endtask

  task automatic test_length();
    txm_fault_e kinds[] = '{FAULT_EARLY_LAST, FAULT_LATE_LAST, FAULT_KEEP, FAULT_ZERO_LENGTH};
    for (int i = 0; i < 48; i++) begin
      txm_frame fr = make_frame(1, 300, 5);
      fr.fault = kinds[i%4];
      if (fr.fault == FAULT_EARLY_LAST) begin
        if (fr.beats() < 2) fr = make_frame(9, 300, 5);
        fr.fault      = FAULT_EARLY_LAST;
        fr.fault_beat = $urandom_range(0, fr.beats() - 2);
      end
      if (fr.fault == FAULT_LATE_LAST) fr.fault_beat = $urandom_range(1, 3);
      if (i % 3 == 0) exp_drv.queue.push_back(fr);
      else pre_drv.queue.push_back(fr);
      pre_drv.queue.push_back(make_frame(1, 100, 4));
    end
    wait_drained(40000);
  endtask

  task automatic test_over_length();
    csr_max_frame_len = 14'd200;
    txm_env::max_frame_len = 200;
    wait_cycles(4);
    for (int i = 0; i < 30; i++) begin
      txm_frame fr = make_frame(180, 400, 5);
      if (i % 2 == 0) exp_drv.queue.push_back(fr);
      else pre_drv.queue.push_back(fr);
    end
    wait_drained(40000);
    csr_max_frame_len = 14'd1518;
    txm_env::max_frame_len = 1518;
  endtask

  task automatic request_verify(bit respond);
    @(negedge clk);
    if (respond) begin
      vfy_send_respond = 1'b1;
      respond_requests++;
    end else begin
      vfy_send_verify = 1'b1;
      verify_requests++;
    end
  endtask

  task automatic test_verify();
    request_verify(0);
    wait_cycles(40);
    request_verify(1);
    wait_cycles(40);
    for (int i = 0; i < 20; i++) begin
      pre_drv.queue.push_back(make_frame(1, 300, 3));
      exp_drv.queue.push_back(make_frame(1, 300, 20));
    end
    for (int i = 0; i < 10; i++) begin
      wait_cycles($urandom_range(20, 80));
      tas_hold = 1'($urandom_range(0, 1));
      request_verify(i % 2 == 1);
      wait_cycles($urandom_range(1, 30));
      tas_hold = 1'b0;
      wait (!vfy_send_verify && !vfy_send_respond);
    end
    tas_hold = 1'b0;
    wait_drained(40000);
  endtask

  task automatic test_hold();
    for (int i = 0; i < 60; i++) begin
      pre_drv.queue.push_back(make_frame(1, 400, 2));
      if (i % 3 == 0) exp_drv.queue.push_back(make_frame(1, 300, 40));
    end
    for (int i = 0; i < 60; i++) begin
      wait_cycles($urandom_range(5, 60));
      tas_hold = ~tas_hold;
    end
    tas_hold = 1'b0;
    wait_drained(60000);
  endtask

  task automatic test_link_fault();
    for (int i = 0; i < 80; i++) begin
      exp_drv.queue.push_back(make_frame(1, 400, 6));
      pre_drv.queue.push_back(make_frame(1, 400, 6));
    end
    wait_cycles(300);
    set_link(1, 0);
    wait_cycles(400);
    set_link(0, 0);
    wait_cycles(300);
    set_link(0, 1);
    wait_cycles(300);
    set_link(1, 1);
    wait_cycles(100);
    set_link(0, 0);
    wait_drained(80000);
    if (rf_words == 0) txm_env::fail("no remote fault words during local fault");
  endtask

  task automatic test_reset();
    final_checks();
    clear_scoreboard();
    for (int i = 0; i < 20; i++) begin
      exp_drv.queue.push_back(make_frame(1, 600, 4));
      pre_drv.queue.push_back(make_frame(1, 600, 4));
    end
    wait_cycles(300 + $urandom_range(0, 50));
    apply_reset();
    clear_scoreboard();
    // First cycle after reset: a first beat offered at once is taken in
    // time and sent.
    begin
      txm_frame fr = make_frame(100, 100, 0);
      int release_cycle = txm_env::cycle;
      fr.gap       = 0;
      fr.immediate = 1;
      if (!exp_if.start_ok) txm_env::fail("start_ok low in the first cycle after reset");
      exp_drv.queue.push_back(fr);
      wait_cycles(3);
      if (exp_drv.records.size() == 0 && !exp_drv.busy) txm_env::fail("no transfer after reset");
      wait_drained(4000);
      if (exp_drv.records.size() != 1 || exp_drv.records[0].accept_cycle > release_cycle + 1)
        txm_env::fail("first beat after reset not taken in the second cycle");
    end
    if (wire_frames.size() != 1) txm_env::fail("frame after reset not sent");
  endtask

  task automatic test_random();
    for (int i = 0; i < 300; i++) begin
      txm_frame fr = make_frame(1, 1514, 12);
      if ($urandom_range(0, 9) == 0) begin
        fr.fault        = FAULT_UNDERRUN;
        fr.fault_beat   = 1 + $urandom_range(0, fr.beats() - 1);
        fr.fault_cycles = $urandom_range(1, 3);
      end
      if ($urandom_range(0, 2) == 0) exp_drv.queue.push_back(fr);
      else pre_drv.queue.push_back(fr);
    end
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          wait_cycles($urandom_range(20, 200));
          tas_hold = ($urandom_range(0, 3) == 0);
          if ($urandom_range(0, 5) == 0 && !vfy_send_verify) request_verify(0);
          if ($urandom_range(0, 5) == 0 && !vfy_send_respond) request_verify(1);
        end
        tas_hold = 1'b0;
      end
    join
    wait_drained(200000);
  endtask

  // PREEMPTION TESTS
  task automatic wait_accept(txm_driver drv, int previous);
    while (drv.last_accept_cycle == previous) @(negedge clk);
  endtask

  function automatic txm_frame fixed_frame(int unsigned len);
    txm_frame fr = make_frame(len, len, 0);
    fr.gap = 0;
    return fr;
  endfunction

  task automatic set_afs(int afs);
    csr_add_frag_size = 2'(afs);
    wait_cycles(1);
  endtask

  // Long preemptable frames back to back with express frames arriving at
  // random points, every addFragSize.
  task automatic test_preempt_random();
    for (int afs = 0; afs < 4; afs++) begin
      set_afs(afs);
      for (int i = 0; i < 30; i++) begin
        txm_frame fr = (i % 4 == 0) ? make_frame(
            64 * (1 + afs) + 50, 64 * (1 + afs) + 140, 0
        ) : make_frame(
            60, 1514, 0
        );
        fr.gap = 0;
        pre_drv.queue.push_back(fr);
      end
      for (int i = 0; i < 40; i++) begin
        txm_frame fr = make_frame(60, 300, 0);
        fr.gap = $urandom_range(0, 150);
        exp_drv.queue.push_back(fr);
      end
      wait_drained(100000);
    end
  endtask

  // One frame with two allowed cut words, an express frame made ready at
  // every cycle around them. The remainder after a cut ends in each lane.
  // The longest frame that cannot be cut, with the express frame just behind
  // its header, gives the longest wait.
  int edge_lengths[4][$];
  task automatic test_preempt_edge();
    for (int afs = 0; afs < 4; afs++) begin
      int min_frag = 64 * (1 + afs);
      set_afs(afs);
      for (int offset = 0; offset <= 6; offset++) begin
        int previous = pre_drv.last_accept_cycle;
        pre_drv.queue.push_back(fixed_frame(min_frag + 59));
        wait_accept(pre_drv, previous);
        wait_cycles(offset);
        exp_drv.queue.push_back(fixed_frame(64));
        wait_drained(4000);
      end
      for (int lane = 0; lane < 8; lane++) begin
        int unsigned len = min_frag + 68 + lane;
        edge_lengths[afs].push_back(len);
        for (int offset = min_frag / 8 - 8; offset <= min_frag / 8 + 8; offset++) begin
          int previous = pre_drv.last_accept_cycle;
          pre_drv.queue.push_back(fixed_frame(len));
          wait_accept(pre_drv, previous);
          wait_cycles(offset);
          exp_drv.queue.push_back(fixed_frame(64));
          wait_drained(4000);
        end
      end
    end
  endtask

  // Per addFragSize and lane: a cut at the last allowed word, and an express
  // frame that came one word too late and found the frame uncut.
  function automatic void edge_coverage();
    for (int afs = 0; afs < 4; afs++) begin
      int min_frag = 64 * (1 + afs);
      for (int i = 0; i < edge_lengths[afs].size(); i++) begin
        int last_cut = 0;
        int uncut = 0;
        foreach (pre_frames[f]) begin
          txm_pre_reassembly pf = pre_frames[f];
          txm_wire_frame first = wire_frames[pf.first_index];
          if (pf.rec == null || pf.rec.len != edge_lengths[afs][i] || first.afs != afs) continue;
          if (pf.mpackets.size() == 1) uncut++;
          else if (first.octets.size() - 4 == min_frag + 8) last_cut++;
        end
        if (last_cut == 0 || uncut == 0)
          txm_env::fail($sformatf(
                        "afs %0d length %0d: %0d cuts at the last allowed word, %0d uncut frames",
                        afs,
                        edge_lengths[afs][i],
                        last_cut,
                        uncut
                        ));
      end
    end
  endfunction

  // Short express frames keep arriving, so long frames are cut at every
  // allowed word and the fragment count wraps.
  task automatic test_frag_wrap();
    set_afs(0);
    for (int i = 0; i < 6; i++) pre_drv.queue.push_back(fixed_frame(1514));
    for (int i = 0; i < 120; i++) begin
      txm_frame fr = fixed_frame(64);
      fr.gap = $urandom_range(6, 16);
      exp_drv.queue.push_back(fr);
    end
    wait_drained(60000);
  endtask

  // Mode and addFragSize latched at the first header.
  task automatic test_mode_latch();
    int previous;
    // Preemption becomes active under a long SMD-E frame with express waiting.
    set_afs(0);
    vfy_pre_active = 1'b0;
    previous = pre_drv.last_accept_cycle;
    pre_drv.queue.push_back(fixed_frame(1514));
    wait_accept(pre_drv, previous);
    wait_cycles(12);
    vfy_pre_active = 1'b1;
    for (int i = 0; i < 3; i++) exp_drv.queue.push_back(fixed_frame(100));
    wait_drained(8000);

    // Paused frame, then preemption inactive and addFragSize changed.
    for (int variant = 0; variant < 2; variant++) begin
      int old_afs = (variant == 0) ? 0 : 3;
      set_afs(old_afs);
      vfy_pre_active = 1'b1;
      previous = pre_drv.last_accept_cycle;
      pre_drv.queue.push_back(fixed_frame(1514));
      wait_accept(pre_drv, previous);
      wait_cycles(4);
      previous = exp_drv.last_accept_cycle;
      exp_drv.queue.push_back(fixed_frame(600));
      wait_accept(exp_drv, previous);
      vfy_pre_active = 1'b0;
      csr_add_frag_size = 2'(3 - old_afs);
      // Express frames that arrive while each continuation is between the
      // old and the new minimum fragment
      for (int i = 0; i < 4; i++) begin
        txm_frame fr = fixed_frame(80);
        fr.gap = 20 + 4 * i;
        exp_drv.queue.push_back(fr);
      end
      pre_drv.queue.push_back(fixed_frame(300));
      wait_drained(8000);
      vfy_pre_active = 1'b1;
    end
    set_afs(0);
  endtask

  // Hold asserted in mid-frame with a respond pending, an express frame ready
  // at the gate open after the uncuttable stretch, and a verify request
  // withdrawn during hold.
  task automatic test_hold_cut();
    for (int afs = 0; afs < 4; afs++) begin
      set_afs(afs);
      for (int i = 0; i < 24; i++) pre_drv.queue.push_back(make_frame(60, 1514, 0));
      foreach (pre_drv.queue[i]) pre_drv.queue[i].gap = 0;
      for (int i = 0; i < 10; i++) begin
        int ready;
        wait_cycles($urandom_range(20, 160));
        if (!vfy_send_respond && i % 2 == 0) request_verify(1);
        wait_cycles($urandom_range(0, 3));
        tas_hold = 1'b1;
        if (i % 3 == 1) vfy_send_verify = 1'b1;
        wait_cycles(WIRE_BOUND[afs] - 1);
        ready = txm_env::cycle;
        hold_target_at[ready] = 1;
        hold_target_at[ready+1] = 1;
        exp_drv.queue.push_back(fixed_frame($urandom_range(60, 200)));
        wait_cycles(30);
        // Withdrawn before it could start
        vfy_send_verify = 1'b0;
        tas_hold = 1'b0;
      end
      wait_drained(60000);
    end

    // A verify request that falls while its SMD-V is on the wire
    request_verify(0);
    while (open_frame == null) @(negedge clk);
    wait_cycles(2);
    vfy_send_verify = 1'b0;
    wait_drained(4000);
  endtask

  // Link down while a frame is paused: the frame is dropped at its resume
  // point. A short fault leaves it to resume.
  task automatic test_link_pause();
    int previous;
    set_afs(0);
    for (int fault_cycles = 5; fault_cycles <= 300; fault_cycles += 295) begin
      previous = pre_drv.last_accept_cycle;
      pre_drv.queue.push_back(fixed_frame(1514));
      pre_drv.queue.push_back(fixed_frame(400));
      wait_accept(pre_drv, previous);
      wait_cycles(4);
      previous = exp_drv.last_accept_cycle;
      exp_drv.queue.push_back(fixed_frame(800));
      wait_accept(exp_drv, previous);
      wait_cycles(10);
      set_link(1, 0);
      wait_cycles(fault_cycles);
      set_link(0, 0);
      wait_drained(20000);
    end
  endtask

  // MAIN
  initial begin
    string name;
    bit    all;
    int    seed;
    csr_add_frag_size = 2'd0;
    csr_max_frame_len = 14'd1518;
    vfy_pre_active    = 1'b1;
    vfy_send_verify   = 1'b0;
    vfy_send_respond  = 1'b0;
    rxm_local_fault   = 1'b0;
    rxm_remote_fault  = 1'b0;
    tas_hold          = 1'b0;
    latency_min       = '{1000, 1000};
    latency_max       = '{0, 0};
    foreach (kcut_consistent[k]) kcut_consistent[k] = (k > 0);
    exp_drv = new(exp_if, EXP);
    pre_drv = new(pre_if, PRE);
    exp_drv.flush();
    pre_drv.flush();
    // A falling edge starts the asynchronous reset.
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    all = (name == "all");
    txm_env::test_name = name;
    clear_scoreboard();
    wait_cycles(3);
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    fork
      exp_drv.run();
      pre_drv.run();
    join_none
    wait_cycles(2);
    if (all || name == "end_lanes") test_end_lanes();
    if (all || name == "back_to_back") test_back_to_back();
    if (all || name == "interleave") test_interleave();
    if (all || name == "short_burst") test_short_burst();
    if (all || name == "underrun") test_underrun();
    if (all || name == "length") test_length();
    if (all || name == "over_length") test_over_length();
    if (all || name == "verify") test_verify();
    if (all || name == "hold") test_hold();
    if (all || name == "pre_inactive") begin
      vfy_pre_active = 1'b0;
      for (int i = 0; i < 20; i++) pre_drv.queue.push_back(make_frame(1, 300, 3));
      wait_drained(20000);
      vfy_pre_active = 1'b1;
    end
    if (all || name == "link_fault") test_link_fault();
    if (all || name == "random") test_random();
    if (all || name == "reset") test_reset();
    if (all || name == "preempt_random") test_preempt_random();
    if (all || name == "preempt_edge") test_preempt_edge();
    if (all || name == "frag_wrap") test_frag_wrap();
    if (all || name == "mode_latch") test_mode_latch();
    if (all || name == "hold_cut") test_hold_cut();
    if (all || name == "link_pause") test_link_pause();
    final_checks();
    if (!txm_env::ended) check_preemption(name);
    if (u_dut.u_chk.failures != 0)
      txm_env::fail($sformatf("%0d assertion failures", u_dut.u_chk.failures));
    if (!txm_env::ended) begin
      $display(
          "wire frames good %p, error %p, underrun %p, dropped %p, verify %0d, respond %0d, remote fault words %0d",
          wire_good, wire_error, wire_underrun, dropped_count, verify_frames, respond_frames,
          rf_words);
      $display("idle-link latency express %0d, preemptable %0d cycles", idle_latency[EXP],
               idle_latency[PRE]);
      $display("mCRC mPackets %0d, most continuations of one frame %0d, paused frames dropped %0d",
               frag_mpackets, max_continuations, dropped_paused);
      $display("K_cut consistent with %s over %0d allowed words", kcut_text(), cut_checked_words);
      for (int afs = 0; afs < 4; afs++)
      if (wait_count[afs] != 0)
        $display(
            "express wait afs %0d: worst %0d cycles over %0d frames, bound %0d",
            afs,
            wait_worst[afs],
            wait_count[afs],
            WAIT_BOUND[afs]
        );
      if (hold_target_count != 0)
        $display(
            "express start after gate open under hold: worst %0d cycles over %0d frames",
            hold_target_worst,
            hold_target_count
        );
      $display("latency express %0d..%0d, preemptable %0d..%0d cycles", latency_min[EXP],
               latency_max[EXP], latency_min[PRE], latency_max[PRE]);
      $display("TEST %s PASSED", name);
      txm_env::ended = 1;
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    txm_env::fail("cycle watchdog expired");
  end

endmodule
