// Assertions on the transmit MAC merge
module jmm_txm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] tas_exp_tdata,
    input logic [ 7:0] tas_exp_tkeep,
    input logic        tas_exp_tvalid,
    input logic        tas_exp_tlast,
    input logic [31:0] tas_exp_tuser,
    input logic        txm_exp_tready,
    input logic        txm_exp_start_ok,
    input logic [63:0] tas_pre_tdata,
    input logic [ 7:0] tas_pre_tkeep,
    input logic        tas_pre_tvalid,
    input logic        tas_pre_tlast,
    input logic [31:0] tas_pre_tuser,
    input logic        txm_pre_tready,
    input logic        txm_pre_start_ok,
    input logic        tas_exp_pending,
    input logic        tas_hold,
    input logic [ 1:0] csr_add_frag_size,
    input logic        vfy_pre_active,
    input logic        rxm_local_fault,
    input logic        rxm_remote_fault,
    input logic        txm_verify_sent,
    input logic        txm_respond_sent,
    input logic [63:0] xgmii_txd,
    input logic [ 7:0] xgmii_txc,
    input logic        txm_ts_valid,
    input logic [ 2:0] txm_ts_lane,
    input logic [ 9:0] txm_events,

    // INTERNAL
    input logic       exp_skid_in_valid,
    input logic       exp_skid_in_ready,
    input logic       exp_skid_out_valid,
    input logic       exp_skid_out_ready,
    input logic       pre_skid_in_valid,
    input logic       pre_skid_in_ready,
    input logic       pre_skid_out_valid,
    input logic       pre_skid_out_ready,
    input logic       exp_frame_start,
    input logic       pre_frame_start,
    input logic       exp_drop_head,
    input logic       pre_drop_head,
    input logic [1:0] design_deficit,
    input logic       design_busy,
    input logic       design_head_s1,
    input logic       design_head_s2,
    input logic       design_head_s3,
    input logic       design_client_word,
    input logic       design_end,
    input logic [7:0] design_word_top,
    input logic       design_shift,
    input logic       design_direct,
    input logic       design_source_exp,
    input logic       design_start_pre,
    input logic       design_start_cont,
    input logic       design_start_verify,
    input logic       design_start_respond,
    input logic       design_pre_word,
    input logic       design_cut,
    input logic [ 7:0] exp_beat_tkeep,
    input logic        exp_beat_tlast,
    input logic        exp_beat_gap,
    input logic [ 7:0] pre_beat_tkeep,
    input logic        pre_beat_tlast,
    input logic        pre_beat_gap,
    input logic [13:0] exp_head_len,
    input logic [13:0] pre_head_len,
    input logic        frame_over,
    input logic [13:0] csr_max_frame_len
);

  `include "jmm_defs.vh"
  `include "rx/jmm_wire_codes.svh"

  // FAILURE COUNT
  // The testbench reads the count, so a failed assertion also fails the test.
  int failures = 0;

  function void report(string name);
    failures++;
    $error("assertion %s failed", name);
  endfunction

  // CLIENT FRAME TRACKING
  logic exp_in_frame;
  logic pre_in_frame;
  logic exp_offer_q;  // a first beat was offered and not taken
  logic pre_offer_q;
  int   exp_fill;
  int   pre_fill;
  int   exp_unstarted;
  int   pre_unstarted;

  wire  exp_skid_in = exp_skid_in_valid && exp_skid_in_ready;
  wire  exp_skid_out = exp_skid_out_valid && exp_skid_out_ready;
  wire  exp_skid_valid = exp_skid_out_valid;
  wire  pre_skid_in = pre_skid_in_valid && pre_skid_in_ready;
  wire  pre_skid_out = pre_skid_out_valid && pre_skid_out_ready;
  wire  pre_skid_valid = pre_skid_out_valid;
  wire  exp_take = tas_exp_tvalid && txm_exp_tready;
  wire  pre_take = tas_pre_tvalid && txm_pre_tready;
  wire  exp_first_offer = tas_exp_tvalid && !exp_in_frame && !exp_offer_q;
  wire  pre_first_offer = tas_pre_tvalid && !pre_in_frame && !pre_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_in_frame  <= 1'b0;
      pre_in_frame  <= 1'b0;
      exp_offer_q   <= 1'b0;
      pre_offer_q   <= 1'b0;
      exp_fill      <= 0;
      pre_fill      <= 0;
      exp_unstarted <= 0;
      pre_unstarted <= 0;
    end else begin
      if (exp_take) exp_in_frame <= !tas_exp_tlast;
      if (pre_take) pre_in_frame <= !tas_pre_tlast;
      exp_offer_q <= tas_exp_tvalid && !exp_in_frame && !exp_take;
      pre_offer_q <= tas_pre_tvalid && !pre_in_frame && !pre_take;
      exp_fill <= exp_fill + int'(exp_skid_in) - int'(exp_skid_out);
      pre_fill <= pre_fill + int'(pre_skid_in) - int'(pre_skid_out);
      exp_unstarted <= exp_unstarted + int'(exp_take && !exp_in_frame) -
          int'(exp_frame_start) - int'(exp_drop_head);
      pre_unstarted <= pre_unstarted + int'(pre_take && !pre_in_frame) -
          int'(pre_frame_start) - int'(pre_drop_head);
    end
  end

  // HANDSHAKES
  a_exp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tas_exp_tvalid && !txm_exp_tready |=> tas_exp_tvalid &&
      $stable(
      {tas_exp_tdata, tas_exp_tkeep, tas_exp_tlast, tas_exp_tuser}
  ))
  else report("a_exp_stable");
  a_pre_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tas_pre_tvalid && !txm_pre_tready |=> tas_pre_tvalid &&
      $stable(
      {tas_pre_tdata, tas_pre_tkeep, tas_pre_tlast, tas_pre_tuser}
  ))
  else report("a_pre_stable");

  a_exp_start_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_first_offer |-> txm_exp_start_ok || $past(
      txm_exp_start_ok
  ))
  else report("a_exp_start_ok");
  a_pre_start_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_first_offer |-> txm_pre_start_ok || $past(
      txm_pre_start_ok
  ))
  else report("a_pre_start_ok");
  a_exp_first_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_first_offer && !txm_exp_tready |=> txm_exp_tready)
  else report("a_exp_first_taken");
  a_pre_first_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_first_offer && !txm_pre_tready |=> txm_pre_tready)
  else report("a_pre_first_taken");
  a_exp_start_ok_offer :
  assert property (@(posedge clk) disable iff (!rst_n) exp_first_offer |-> !txm_exp_start_ok)
  else report("a_exp_start_ok_offer");
  a_pre_start_ok_offer :
  assert property (@(posedge clk) disable iff (!rst_n) pre_first_offer |-> !txm_pre_start_ok)
  else report("a_pre_start_ok_offer");

  // SKID BUFFERS
  a_exp_skid_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_fill >= 0 && exp_fill <= 2 && exp_skid_valid == (exp_fill != 0))
  else report("a_exp_skid_fill");
  a_pre_skid_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_fill >= 0 && pre_fill <= 2 && pre_skid_valid == (pre_fill != 0))
  else report("a_pre_skid_fill");
  a_exp_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) exp_unstarted >= 0 && exp_unstarted <= 1)
  else report("a_exp_one_waiting");
  a_pre_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) pre_unstarted >= 0 && pre_unstarted <= 1)
  else report("a_pre_one_waiting");

  // RESET VALUES
  a_reset_outputs :
  assert property (@(posedge clk)
      !rst_n |-> !txm_exp_tready && !txm_pre_tready && xgmii_txc == 8'hFF &&
      xgmii_txd == {8{WIRE_IDLE}})
  else report("a_reset_outputs");

  // WIRE FRAMING
  // The model below walks the lanes in wire order and keeps the frame state,
  // the last /T/ position and the deficit idle count of the gap rule.
  logic   wire_open;
  logic   wire_error_end;  // /E/ seen, /T/ must follow
  logic   wire_started;  // a /T/ was seen since reset
  longint word_index;
  longint term_pos;
  longint earliest_pos;
  int     deficit;
  logic   lane_fault;  // a lane broke the coding rules
  logic   start_early;  // /S/ before the gap rule allows it
  logic   start_lane_late;  // late /S/ not in lane 0
  logic   start_in_frame;
  logic   gap_short;
  logic   has_term;
  logic   has_smd_e;

  always_ff @(posedge clk or negedge rst_n) begin
    logic         open;
    logic         error_end;
    logic         started;
    longint       tpos;
    longint       epos;
    int           dic;
    logic         fault;
    logic         early;
    logic         late_lane;
    logic         in_frame;
    logic         short_gap;
    logic         term;
    logic   [7:0] octet;
    longint       pos;
    int           residue;
    longint       first_allowed;
    int           sequence_left;
    if (!rst_n) begin
      wire_open       <= 1'b0;
      wire_error_end  <= 1'b0;
      wire_started    <= 1'b0;
      word_index      <= 0;
      term_pos        <= 0;
      earliest_pos    <= 0;
      deficit         <= 0;
      lane_fault      <= 1'b0;
      start_early     <= 1'b0;
      start_lane_late <= 1'b0;
      start_in_frame  <= 1'b0;
      gap_short       <= 1'b0;
      has_term        <= 1'b0;
    end else begin
      open          = wire_open;
      error_end     = wire_error_end;
      started       = wire_started;
      tpos          = term_pos;
      epos          = earliest_pos;
      dic           = deficit;
      fault         = 1'b0;
      early         = 1'b0;
      late_lane     = 1'b0;
      in_frame      = 1'b0;
      short_gap     = 1'b0;
      term          = 1'b0;
      sequence_left = 0;
      for (int lane = 0; lane < 8; lane++) begin
        octet = xgmii_txd[lane*8+:8];
        pos   = word_index * 8 + longint'(lane);
        if (sequence_left > 0) begin
          if (xgmii_txc[lane]) fault = 1'b1;
          sequence_left--;
        end else if (!xgmii_txc[lane]) begin
          if (!open) fault = 1'b1;
          if (error_end) fault = 1'b1;
        end else if (octet == WIRE_START) begin
          if (lane != 0 && lane != 4) fault = 1'b1;
          if (open) in_frame = 1'b1;
          if (started) begin
            if (pos < epos) early = 1'b1;
            if (pos - tpos < longint'(WIRE_IPG_MIN_OCTETS)) short_gap = 1'b1;
            first_allowed = (epos + 3) / 4 * 4;
            if (pos != first_allowed && lane != 0) late_lane = 1'b1;
          end
          open = 1'b1;
        end else if (octet == WIRE_TERM) begin
          if (!open) fault = 1'b1;
          open      = 1'b0;
          error_end = 1'b0;
          started   = 1'b1;
          term      = 1'b1;
          tpos      = pos;
          residue   = int'((pos + 12) % 4);
          if (residue == 0) begin
            epos = pos + 12;
          end else if (dic + residue <= 3) begin
            epos = pos + 12 - longint'(residue);
            dic  = dic + residue;
          end else begin
            epos = pos + 16 - longint'(residue);
            dic  = dic - (4 - residue);
          end
        end else if (octet == WIRE_ERROR) begin
          if (!open || error_end) fault = 1'b1;
          error_end = 1'b1;
        end else if (octet == WIRE_SEQUENCE) begin
          if (open || (lane != 0 && lane != 4)) fault = 1'b1;
          sequence_left = 3;
        end else if (octet == WIRE_IDLE) begin
          if (open) fault = 1'b1;
        end else begin
          fault = 1'b1;
        end
      end
      wire_open       <= open;
      wire_error_end  <= error_end;
      wire_started    <= started;
      term_pos        <= tpos;
      earliest_pos    <= epos;
      deficit         <= dic;
      word_index      <= word_index + 1;
      lane_fault      <= fault;
      start_early     <= early;
      start_lane_late <= late_lane;
      start_in_frame  <= in_frame;
      gap_short       <= short_gap;
      has_term        <= term;
    end
  end

  // Flags describe the word of the previous cycle.
  a_lane_coding :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_fault)
  else report("a_lane_coding");
  a_no_start_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !start_in_frame)
  else report("a_no_start_in_frame");
  a_gap_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) !gap_short)
  else report("a_gap_minimum");
  a_gap_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !start_early)
  else report("a_gap_rule");
  a_late_start_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) !start_lane_late)
  else report("a_late_start_lane0");
  a_deficit_range :
  assert property (@(posedge clk) disable iff (!rst_n) deficit >= 0 && deficit <= 3)
  else report("a_deficit_range");

  // The design settles its deficit idle count before the frame reaches the
  // wire, so the two agree once the wire and the pipeline are quiet.
  int quiet_words;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_words <= 0;
    end else if (xgmii_txc == 8'hFF && xgmii_txd == {8{WIRE_IDLE}} && !design_busy &&
                 !design_head_s1 && !design_head_s2 && !design_head_s3) begin
      quiet_words <= quiet_words + 1;
    end else begin
      quiet_words <= 0;
    end
  end

  a_deficit_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_words >= 2 && wire_started |-> int'(design_deficit) == deficit)
  else report("a_deficit_matches");

  // WORD TIMING
  // Every full data word leaves its last octet a fixed five cycles after its
  // decision, whatever the start lane, which the fragment cut relies on. A
  // direct express frame leaves one cycle earlier, and only express frames
  // go direct.
  localparam int WORD_DELAY = 5;
  localparam int DIRECT_WORD_DELAY = 4;

  a_direct_express :
  assert property (@(posedge clk) disable iff (!rst_n)
      design_busy && design_direct |-> design_source_exp && !design_shift)
  else report("a_direct_express");

  a_direct_word_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      design_client_word && !design_end && design_direct |-> ##DIRECT_WORD_DELAY
      (!xgmii_txc[7] && xgmii_txd[63:56] == $past(
      design_word_top, DIRECT_WORD_DELAY
  )))
  else report("a_direct_word_timing");

  a_word_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      design_client_word && !design_end && !design_direct |-> ##WORD_DELAY
      ($past(
      design_shift, WORD_DELAY
  ) ? (!xgmii_txc[3] && xgmii_txd[31:24] == $past(
      design_word_top, WORD_DELAY
  )) : (!xgmii_txc[7] && xgmii_txd[63:56] == $past(
      design_word_top, WORD_DELAY
  ))))
  else report("a_word_timing");

  // PULSES TIED TO THE WIRE
  always_comb begin
    has_smd_e = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      if (int'(txm_ts_lane) == lane && !xgmii_txc[lane] && xgmii_txd[lane*8+:8] == WIRE_SMD_E)
        has_smd_e = 1'b1;
    end
  end

  wire term_now = |(xgmii_txc & {
      xgmii_txd[63:56] == WIRE_TERM,
      xgmii_txd[55:48] == WIRE_TERM,
      xgmii_txd[47:40] == WIRE_TERM,
      xgmii_txd[39:32] == WIRE_TERM,
      xgmii_txd[31:24] == WIRE_TERM,
      xgmii_txd[23:16] == WIRE_TERM,
      xgmii_txd[15:8] == WIRE_TERM,
      xgmii_txd[7:0] == WIRE_TERM
  });
  wire end_pulse = txm_verify_sent || txm_respond_sent || txm_events[JMM_TXEV_FRAG] ||
      |txm_events[JMM_TXEV_PRE_UNDERRUN:JMM_TXEV_EXP_FRAME];

  a_timestamp_on_smd :
  assert property (@(posedge clk) disable iff (!rst_n) txm_ts_valid |-> has_smd_e)
  else report("a_timestamp_on_smd");
  a_end_pulse_on_term :
  assert property (@(posedge clk) disable iff (!rst_n) end_pulse |-> term_now)
  else report("a_end_pulse_on_term");
  a_one_end_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        txm_verify_sent,
        txm_respond_sent,
        txm_events[JMM_TXEV_FRAG],
        txm_events[JMM_TXEV_PRE_UNDERRUN:JMM_TXEV_EXP_FRAME]
      }
  ))
  else report("a_one_end_pulse");

  // HOLD EVENT
  logic hold_prev;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_prev <= 1'b0;
    else hold_prev <= tas_hold;
  end

  a_hold_event :
  assert property (@(posedge clk) disable iff (!rst_n) txm_events[JMM_TXEV_HOLD] == $past(
      tas_hold && !hold_prev
  ))
  else report("a_hold_event");

  // STARTS WHILE EXPRESS WAITS OR HOLD IS ASSERTED
  // Only an express frame may start while one waits (announced, offered or
  // taken and not started) or while hold is asserted.
  wire express_waiting = tas_exp_pending || (tas_exp_tvalid && !exp_in_frame) ||
      (exp_unstarted != 0);
  wire other_start = design_start_pre || design_start_cont || design_start_verify ||
      design_start_respond;

  a_no_start_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      other_start |-> !express_waiting && !tas_hold)
  else report("a_no_start_in_wait");

  // MINIMUM FRAGMENT
  int fragment_words;
  logic [1:0] frame_afs;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fragment_words <= 0;
      frame_afs      <= 2'd0;
    end else begin
      if (design_start_pre) frame_afs <= csr_add_frag_size;
      if (design_start_pre || design_start_cont) fragment_words <= 0;
      else if (design_pre_word) fragment_words <= fragment_words + 1;
    end
  end

  a_cut_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      design_cut |-> design_pre_word && (fragment_words + 1 >= 8 * (1 + int'(frame_afs))))
  else report("a_cut_minimum");
  a_cut_request :
  assert property (@(posedge clk) disable iff (!rst_n) design_cut |-> express_waiting || tas_hold)
  else report("a_cut_request");

  // FORMAL PROPERTIES
  // The same rules as the formal harness of the merge, judged at the ports.
  // Each is evaluated one cycle late, because the SMD of a lane-4 start is in
  // the next word.
  logic [63:0] prior_word;
  logic [ 7:0] prior_ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_word <= {8{WIRE_IDLE}};
      prior_ctrl <= 8'hFF;
    end else begin
      prior_word <= xgmii_txd;
      prior_ctrl <= xgmii_txc;
    end
  end

  wire prior_start0 = prior_ctrl[0] && prior_word[7:0] == WIRE_START;
  wire prior_start4 = prior_ctrl[4] && prior_word[39:32] == WIRE_START;
  wire prior_header = prior_start0 || prior_start4;
  wire [7:0] prior_octet6 = prior_start0 ? prior_word[55:48] : xgmii_txd[23:16];
  wire [7:0] prior_octet7 = prior_start0 ? prior_word[63:56] : xgmii_txd[31:24];
  wire prior_smd_c = prior_octet6 inside {WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3};
  wire prior_smd_s = prior_octet6 == WIRE_PREAMBLE &&
      prior_octet7 inside {WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3};
  wire prior_express = prior_header && prior_octet6 == WIRE_PREAMBLE && prior_octet7 == WIRE_SMD_E;

  logic prior_term;
  logic prior_error;
  int prior_data;
  always_comb begin
    prior_term  = 1'b0;
    prior_error = 1'b0;
    prior_data  = 0;
    for (int lane = 0; lane < 8; lane++) begin
      if (prior_ctrl[lane] && prior_word[lane*8+:8] == WIRE_TERM) prior_term = 1'b1;
      if (prior_ctrl[lane] && prior_word[lane*8+:8] == WIRE_ERROR) prior_error = 1'b1;
      if (!prior_ctrl[lane]) prior_data++;
    end
  end

  // PREEMPTABLE FRAMES SENT WITH SMD-E
  // Counted from the start decision to the /T/, because the next start
  // decision can come before that /T/. A preemptable end closes one only
  // when the header of the ending frame was SMD-E.
  int   inactive_frames;
  logic last_header_smd_e;
  wire  pre_end = |{txm_events[JMM_TXEV_PRE_FRAME], txm_events[JMM_TXEV_PRE_ERROR],
      txm_events[JMM_TXEV_PRE_UNDERRUN]};
  wire  ending_smd_e = prior_header ? prior_express : last_header_smd_e;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inactive_frames   <= 0;
      last_header_smd_e <= 1'b0;
    end else begin
      if (prior_header) last_header_smd_e <= prior_express;
      inactive_frames <= inactive_frames + int'(design_start_pre && !vfy_pre_active) -
          int'(pre_end && ending_smd_e);
    end
  end

  // Events and levels of the judged cycle
  logic prior_frag;
  logic prior_waiting;
  logic prior_void;
  logic prior_mpacket_frame;  // a preemptable frame sent as mPackets is open

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_frag    <= 1'b0;
      prior_waiting <= 1'b0;
      prior_void    <= 1'b1;
    end else begin
      prior_frag    <= txm_events[JMM_TXEV_FRAG];
      prior_waiting <= express_waiting;
      prior_void    <= rxm_local_fault || rxm_remote_fault || inactive_frames != 0;
    end
  end

  // EXPRESS WAIT BOUND
  // The wait runs to the /S/ word of the frame from the later of instants
  // (a) and (b). Instant (a) starts the last unbroken run of express waiting,
  // which the class selector reports on the pending request SELECT_LATENCY
  // cycles late. The run holds from the first beat at the merge to its /S/.
  // A first beat offered to the merge was taken at its port in the cycle
  // before, so a gap in the request in that cycle does not break the run.
  //
  // Instant (b) is the cycle after the previous express /T/, or after an
  // /E/ end or a drop the cycle in which the merge takes the frame's tlast
  // beat. The port took that beat at least one cycle earlier, which the
  // merge cannot see, so such a wait may be measured short by the bridge's
  // queue. Windows that meet a link down or a preemptable frame sent with
  // SMD-E are not judged.
  //
  // Frames are kept in stream order and each end goes to its own frame,
  // because a frame dropped at link down leaves the wait while the frame
  // before it can still be on the wire. Instant (b) comes only from the
  // latest frame that left the wait, at its /S/ or at its dropped head.
  localparam int SELECT_LATENCY = 1;
  localparam int FRAME_SLOTS = 4;

  typedef struct {
    longint tlast;  // cycle the merge took its tlast beat
    longint term;  // cycle after its /T/
    logic   dropped;
    logic   shown;  // its /S/ was seen
    logic   ended;
    logic   cut;  // ended with /E/ or dropped
  } express_frame_t;

  function automatic int express_target(input logic [1:0] afs);
    return (64 * (1 + int'(afs)) + 86 + 7) / 8 + 12;
  endfunction

  longint cycle_now;
  logic   run_prior;  // express waiting in the judged cycle before
  longint run_start;  // instant (a) of the run
  logic   previous_known;
  longint previous_end;  // instant (b)
  longint last_void;
  int     exp_unsent;  // express frames started and not yet seen as /S/
  logic   wait_judged;
  longint wait_length;  // judged cycle to instant (a) or (b), whichever is later
  int     wait_target;

  // Express frames from the oldest not yet closed
  express_frame_t express_frames[FRAME_SLOTS];  // by stream position modulo FRAME_SLOTS
  int             frames_closed;  // leading frames ended with instant (b) known
  int             frames_taken;  // first beats taken by the merge
  int             tlasts_taken;
  int             frames_decided;  // frames started or dropped at their head
  int             frame_left;  // latest frame that left the wait, -1 for none
  logic           frames_lost;  // an end with no frame to take it, or the slots overrun

  always_comb begin
    wait_target = express_target(csr_add_frag_size);
    if (express_target(frame_afs) > wait_target) wait_target = express_target(frame_afs);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    longint judged;
    longint from;
    longint run_from;
    longint previous;
    logic   known;
    logic   wire_end;
    logic   wire_bad_end;
    logic   express_drop;
    logic   drop_kind;
    logic   matched;
    logic   closing;
    logic   lost;
    int     closed;
    int     taken;
    int     tlasts;
    int     decided;
    int     left;
    int     slot;
    int     unsent;
    logic   run;
    express_frame_t frames[FRAME_SLOTS];
    if (!rst_n) begin
      cycle_now      <= 0;
      run_prior      <= 1'b0;
      run_start      <= 0;
      frames_closed  <= 0;
      frames_taken   <= 0;
      tlasts_taken   <= 0;
      frames_decided <= 0;
      frame_left     <= -1;
      frames_lost    <= 1'b0;
      previous_known <= 1'b1;
      previous_end   <= 0;
      last_void      <= 0;
      exp_unsent     <= 0;
      wait_judged    <= 1'b0;
      wait_length    <= 0;
      for (int index = 0; index < FRAME_SLOTS; index++) express_frames[index] <= '{default: 0};
    end else begin
      judged = cycle_now - 1;
      previous = previous_end;
      known = previous_known;
      frames = express_frames;
      closed = frames_closed;
      taken = frames_taken;
      tlasts = tlasts_taken;
      decided = frames_decided;
      left = frame_left;
      lost = frames_lost;
      unsent = exp_unsent;
      express_drop = txm_events[JMM_TXEV_EXP_DROP];
      wire_bad_end = txm_events[JMM_TXEV_EXP_ERROR] || txm_events[JMM_TXEV_EXP_UNDERRUN];
      wire_end = txm_events[JMM_TXEV_EXP_FRAME] || wire_bad_end;

      // Run of the judged cycle
      run = prior_waiting || exp_unsent != 0 || exp_first_offer;
      run_from = (run && !run_prior) ? judged - SELECT_LATENCY : run_start;

      // Express /S/ in the judged word, the oldest started frame not yet seen
      if (prior_express && unsent != 0) begin
        unsent  = unsent - 1;
        matched = 1'b0;
        for (int index = closed; index < decided; index++) begin
          slot = index % FRAME_SLOTS;
          if (!matched && !frames[slot].dropped && !frames[slot].shown) begin
            frames[slot].shown = 1'b1;
            if (index > left) left = index;
            matched = 1'b1;
          end
        end
        if (!matched) lost = 1'b1;
      end

      // Beats taken, heads started or dropped
      if (exp_take && !exp_in_frame) begin
        if (taken - closed >= FRAME_SLOTS) lost = 1'b1;
        frames[taken%FRAME_SLOTS] = '{default: 0};
        taken++;
      end
      if (exp_take && tas_exp_tlast) begin
        frames[tlasts%FRAME_SLOTS].tlast = cycle_now;
        tlasts++;
      end
      if (exp_frame_start || exp_drop_head) begin
        if (decided >= taken) lost = 1'b1;
        frames[decided%FRAME_SLOTS].dropped = exp_drop_head;
        if (exp_drop_head) left = decided;
        decided++;
      end

      // A drop ends the oldest dropped frame, a wire end the oldest frame on
      // the wire. A short frame dropped behind one still on the wire can be
      // counted in the cycle of that frame's end, so both are taken.
      for (int kind = 0; kind < 2; kind++) begin
        drop_kind = kind == 1;
        if (drop_kind ? express_drop : wire_end) begin
          matched = 1'b0;
          for (int index = closed; index < decided; index++) begin
            slot = index % FRAME_SLOTS;
            if (!matched && !frames[slot].ended &&
                (drop_kind ? frames[slot].dropped : frames[slot].shown)) begin
              frames[slot].ended = 1'b1;
              frames[slot].cut = drop_kind || wire_bad_end;
              frames[slot].term = cycle_now + 1;
              matched = 1'b1;
            end
          end
          if (!matched) lost = 1'b1;
        end
      end

      // Instant (b) of the latest frame that left the wait
      if (left >= closed) begin
        slot  = left % FRAME_SLOTS;
        known = frames[slot].ended && (!frames[slot].cut || left < tlasts);
        if (known) previous = frames[slot].cut ? frames[slot].tlast : frames[slot].term;
      end

      // Closed frames leave the slots in stream order
      closing = 1'b1;
      for (int index = 0; index < FRAME_SLOTS; index++) begin
        slot = closed % FRAME_SLOTS;
        closing = closing && closed < decided && frames[slot].ended &&
            (!frames[slot].cut || closed < tlasts);
        if (closing) closed++;
      end
      unsent = unsent + int'(exp_frame_start);

      from = (previous > run_from) ? previous : run_from;
      cycle_now <= cycle_now + 1;
      run_prior <= run;
      run_start <= run_from;
      previous_end <= previous;
      previous_known <= known;
      express_frames <= frames;
      frames_closed <= closed;
      frames_taken <= taken;
      tlasts_taken <= tlasts;
      frames_decided <= decided;
      frame_left <= left;
      frames_lost <= lost;
      exp_unsent <= unsent;
      if (prior_void) last_void <= judged;
      wait_judged <= run && known && !prior_express && !prior_void && last_void < from;
      wait_length <= judged + 1 - from;
    end
  end

  a_express_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_judged |-> wait_length <= wait_target)
  else report("a_express_wait");

  a_express_wait_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frames_lost && frames_taken - frames_closed <= FRAME_SLOTS && exp_unsent >= 0 &&
      exp_unsent <= 3 && inactive_frames >= 0 && inactive_frames <= 2)
  else report("a_express_wait_tracking");

  // FRAGMENT RULES
  // A non-final mPacket carries at least the minimum fragment of the frame's
  // addFragSize, and a final continuation ended by its FCS at least 60 data
  // octets. Header and CRC are 11 data-coded octets.
  logic packet_open;
  logic packet_cont;
  logic packet_pre;
  logic packet_error;
  int packet_octets;
  logic frame_paused;

  wire octets_open = prior_header || packet_open;
  wire cont_open = prior_header ? prior_smd_c : packet_cont;
  wire pre_open = prior_header ? (prior_smd_c || prior_smd_s) : packet_pre;
  wire error_open = (!prior_header && packet_error) || prior_error;
  wire [31:0] octets_now = (prior_header ? 0 : packet_octets) + prior_data;
  wire packet_end = octets_open && prior_term;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open   <= 1'b0;
      packet_cont   <= 1'b0;
      packet_pre    <= 1'b0;
      packet_error  <= 1'b0;
      packet_octets <= 0;
      frame_paused  <= 1'b0;
    end else begin
      packet_open   <= octets_open && !prior_term;
      packet_cont   <= cont_open;
      packet_pre    <= pre_open;
      packet_error  <= error_open;
      packet_octets <= octets_now;
      if (packet_end && prior_frag) frame_paused <= 1'b1;
      else if ((prior_header && prior_smd_c) || txm_events[JMM_TXEV_PRE_DROP]) frame_paused <= 1'b0;
    end
  end

  a_fragment_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_end && prior_frag |-> pre_open && !error_open &&
      octets_now >= 64 * (1 + int'(frame_afs)) + 11)
  else report("a_fragment_minimum");

  a_fragment_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_end && !prior_frag && cont_open && !error_open |-> octets_now >= 60 + 11)
  else report("a_fragment_rest");

  a_continuation_paused :
  assert property (@(posedge clk) disable iff (!rst_n) prior_header && prior_smd_c |-> frame_paused)
  else report("a_continuation_paused");

  a_start_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_header && prior_smd_s |-> !frame_paused)
  else report("a_start_not_paused");

  // CLIENT WORDS AGAINST THE LENGTH
  // Words are counted from the frame start. Every data word sent must have the
  // tkeep and tlast of its place in a frame of L octets and no gap before it.
  int exp_word_index;
  int pre_word_index;
  int exp_frame_len;
  int pre_frame_len;

  wire exp_data_pull = design_client_word && design_source_exp;

  function automatic logic [7:0] keep_of(input int len, input int index);
    int left;
    left = len - 8 * index;
    keep_of = left >= 8 ? 8'hFF : 8'((1 << left) - 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_word_index <= 0;
      pre_word_index <= 0;
      exp_frame_len  <= 0;
      pre_frame_len  <= 0;
    end else begin
      if (exp_frame_start) begin
        exp_frame_len  <= int'(exp_head_len);
        exp_word_index <= 0;
      end else if (exp_data_pull) begin
        exp_word_index <= exp_word_index + 1;
      end
      if (pre_frame_start) begin
        pre_frame_len  <= int'(pre_head_len);
        pre_word_index <= 0;
      end else if (design_pre_word) begin
        pre_word_index <= pre_word_index + 1;
      end
    end
  end

  a_exp_word_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_data_pull && 8 * exp_word_index < exp_frame_len |->
      exp_beat_tkeep == keep_of(exp_frame_len, exp_word_index) &&
      exp_beat_tlast == (8 * exp_word_index + 8 >= exp_frame_len) && !exp_beat_gap)
  else report("a_exp_word_keep");
  a_pre_word_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      design_pre_word && 8 * pre_word_index < pre_frame_len |->
      pre_beat_tkeep == keep_of(pre_frame_len, pre_word_index) &&
      pre_beat_tlast == (8 * pre_word_index + 8 >= pre_frame_len) && !pre_beat_gap)
  else report("a_pre_word_keep");

  // OVER-LENGTH LIMIT
  // A first beat offered here was taken at its class port in the cycle
  // before, so the frame is judged with the register value of that cycle. A
  // beat offered in the first cycle after reset takes the current value.
  logic [13:0] max_len_prev_q;
  logic        max_len_known_q;
  logic [13:0] exp_judge_len_q;
  logic [13:0] pre_judge_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_len_known_q <= 1'b0;
    end else begin
      max_len_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    max_len_prev_q <= csr_max_frame_len;
    if (exp_first_offer) exp_judge_len_q <= max_len_known_q ? max_len_prev_q : csr_max_frame_len;
    if (pre_first_offer) pre_judge_len_q <= max_len_known_q ? max_len_prev_q : csr_max_frame_len;
  end

  a_exp_over_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_frame_start && exp_judge_len_q >= 14'd64 |->
      frame_over == (int'(exp_head_len) + 4 > int'(exp_judge_len_q)))
  else report("a_exp_over_length");
  a_pre_over_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_frame_start && pre_judge_len_q >= 14'd64 |->
      frame_over == (int'(pre_head_len) + 4 > int'(pre_judge_len_q)))
  else report("a_pre_over_length");

endmodule
