// Assertions on the receive MAC merge streams, fault levels and CRC feed
module jmm_rxm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] rxe_tdata,
    input logic [ 7:0] rxe_tkeep,
    input logic        rxe_tvalid,
    input logic        rxe_tlast,
    input logic [95:0] rxe_tuser,
    input logic [63:0] rxp_tdata,
    input logic [ 7:0] rxp_tkeep,
    input logic        rxp_tvalid,
    input logic        rxp_tlast,
    input logic [95:0] rxp_tuser,
    input logic        rxm_local_fault,
    input logic        rxm_remote_fault,
    input logic        rxm_ts_valid,
    input logic [ 2:0] rxm_ts_lane,
    input logic [ 9:0] rxm_events,
    input logic [ 2:0] rxm_smd_errors,
    input logic        dec_hdr_valid,
    input logic [ 7:0] dec_hdr_smd,
    input logic [ 7:0] dec_hdr_pre,
    input logic [ 1:0] dec_hdr_cuts,
    input logic        asm_smd_error,
    input logic        rxm_crc_exp_valid,
    input logic        rxm_crc_exp_first,
    input logic        rxm_crc_exp_last,
    input logic [ 2:0] rxm_crc_exp_lane,
    input logic        crc_exp_done,
    input logic        rxm_crc_pre_valid,
    input logic        rxm_crc_pre_first,
    input logic        rxm_crc_pre_last,
    input logic [ 2:0] rxm_crc_pre_lane,
    input logic        crc_pre_done,
    input logic [63:0] dec_rxd,
    input logic [ 7:0] dec_rxc,
    input logic        strip_valid,
    input logic        strip_first,
    input logic        strip_exp,
    input logic        strip_pre,
    input logic        strip_cont
);

  `include "jmm_defs.vh"
  `include "rx/jmm_wire_codes.svh"

  localparam int MAX_PENDING = 3;  // frames between the strip stage and the stream
  localparam int QUIET_WORDS = 63;  // whole words of the 128 columns that clear a fault

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !rxe_tvalid && !rxp_tvalid && !rxe_tlast && !rxp_tlast &&
               (rxe_tuser == '0) && (rxp_tuser == '0))
  else $error("receive stream active during reset");

  // EXPRESS BEATS
  a_exp_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rxe_tvalid))
  else $error("express tvalid unknown");

  a_exp_known :
  assert property (@(posedge clk) disable iff (!rst_n) rxe_tvalid |-> !$isunknown(
      {rxe_tkeep, rxe_tlast, rxe_tuser}
  ))
  else $error("express stream unknown");

  a_exp_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxe_tvalid |-> (rxe_tkeep != 8'h00) && ((rxe_tkeep & (rxe_tkeep + 8'h01)) == 8'h00))
  else $error("express tkeep not contiguous from lane 0");

  a_exp_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxe_tvalid && !rxe_tlast |-> rxe_tkeep == 8'hFF)
  else $error("express beat before tlast is partial");

  a_exp_user_last :
  assert property (@(posedge clk) disable iff (!rst_n) rxe_tvalid && !rxe_tlast |-> rxe_tuser == '0)
  else $error("express tuser set before tlast");

  a_exp_ts_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxe_tvalid && rxe_tlast && !rxe_tuser[JMM_RX_TSV_BIT] |-> rxe_tuser[95:2] == '0)
  else $error("express timestamp fields without timestamp valid");

  // PREEMPTABLE BEATS
  a_pre_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rxp_tvalid))
  else $error("preemptable tvalid unknown");

  a_pre_known :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_tvalid |-> !$isunknown(
      {rxp_tkeep, rxp_tlast, rxp_tuser}
  ))
  else $error("preemptable stream unknown");

  a_pre_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxp_tvalid |-> (rxp_tkeep != 8'h00) && ((rxp_tkeep & (rxp_tkeep + 8'h01)) == 8'h00))
  else $error("preemptable tkeep not contiguous from lane 0");

  a_pre_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxp_tvalid && !rxp_tlast |-> rxp_tkeep == 8'hFF)
  else $error("preemptable beat before tlast is partial");

  a_pre_user :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxp_tvalid |-> (rxp_tuser[95:1] == '0) && (rxp_tlast || !rxp_tuser[0]))
  else $error("preemptable tuser outside the bad bit of the tlast beat");

  // FRAME STARTS
  // Every frame on a stream must come from a first word of the strip stage
  // routed to that stream, and none may be lost on the way.
  logic exp_in_frame;
  logic pre_in_frame;
  int   exp_pending;
  int   pre_pending;
  logic exp_start;
  logic pre_start;
  logic exp_first_word;
  logic pre_first_word;

  assign exp_start      = rxe_tvalid && !exp_in_frame;
  assign pre_start      = rxp_tvalid && !pre_in_frame;
  assign exp_first_word = strip_valid && strip_first && strip_exp;
  assign pre_first_word = strip_valid && strip_first && strip_pre && !strip_cont;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_in_frame <= 1'b0;
      pre_in_frame <= 1'b0;
      exp_pending  <= 0;
      pre_pending  <= 0;
    end else begin
      if (rxe_tvalid) exp_in_frame <= !rxe_tlast;
      if (rxp_tvalid) pre_in_frame <= !rxp_tlast;
      exp_pending <= exp_pending + int'(exp_first_word) - int'(exp_start);
      pre_pending <= pre_pending + int'(pre_first_word) - int'(pre_start);
    end
  end

  a_exp_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) exp_start |-> exp_pending > 0)
  else $error("express beat between frames without a start");

  a_pre_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) pre_start |-> pre_pending > 0)
  else $error("preemptable beat between frames without a start");

  a_exp_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) exp_pending <= MAX_PENDING)
  else $error("express frames started but not delivered");

  a_pre_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) pre_pending <= MAX_PENDING)
  else $error("preemptable frames started but not delivered");

  // EVENTS
  a_event_exp_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_events[JMM_RXEV_EXP_FRAME] == (rxe_tvalid && rxe_tlast && !rxe_tuser[JMM_RX_BAD_BIT]))
  else $error("express frame event differs from the good tlast beat");

  a_event_exp_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_events[JMM_RXEV_EXP_ERROR] == (rxe_tvalid && rxe_tlast && rxe_tuser[JMM_RX_BAD_BIT]))
  else $error("express error event differs from the bad tlast beat");

  a_event_pre_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_events[JMM_RXEV_PRE_FRAME] == (rxp_tvalid && rxp_tlast && !rxp_tuser[JMM_RX_BAD_BIT]))
  else $error("preemptable frame event differs from the good tlast beat");

  a_event_pre_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_events[JMM_RXEV_PRE_ERROR] == (rxp_tvalid && rxp_tlast && rxp_tuser[JMM_RX_BAD_BIT]))
  else $error("preemptable error event differs from the bad tlast beat");

  a_event_verify_respond :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rxm_events[JMM_RXEV_VERIFY] && rxm_events[JMM_RXEV_RESPOND]))
  else $error("verify and respond in one cycle");

  // SMD ERROR COUNT
  // Every SMD error of a cycle reaches the count of the next cycle, however long the run.
  wire header_start = (dec_hdr_pre == WIRE_PREAMBLE) && (dec_hdr_smd inside
      {WIRE_SMD_E, WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3, WIRE_SMD_V, WIRE_SMD_R});
  wire header_cont = (dec_hdr_pre inside {WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3}) &&
      (dec_hdr_smd inside {WIRE_FRAG_0, WIRE_FRAG_1, WIRE_FRAG_2, WIRE_FRAG_3});
  wire [2:0] smd_errors_now = 3'(dec_hdr_cuts) + 3'(dec_hdr_valid && !header_start && !header_cont) +
      3'(asm_smd_error);

  a_smd_error_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 rxm_smd_errors == $past(smd_errors_now))
  else $error("SMD errors counted %0d, expected %0d", rxm_smd_errors, $past(smd_errors_now));

  a_smd_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_events[JMM_RXEV_SMD_ERROR] == (rxm_smd_errors != 3'd0))
  else $error("SMD error flag differs from the count");

  a_ts_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_ts_valid |-> (rxm_ts_lane == 3'd7) || (rxm_ts_lane == 3'd3))
  else $error("timestamp lane is not an SMD lane");

  // LINK FAULT LEVELS
  logic [1:0] column_local;
  logic [1:0] column_remote;
  int         quiet_words;

  for (genvar column = 0; column < 2; column++) begin : g_column
    assign column_local[column] = (dec_rxc[4*column+:4] == 4'b0001) &&
        (dec_rxd[32*column+:32] == {WIRE_FAULT_LOCAL, WIRE_SEQUENCE});
    assign column_remote[column] = (dec_rxc[4*column+:4] == 4'b0001) &&
        (dec_rxd[32*column+:32] == {WIRE_FAULT_REMOTE, WIRE_SEQUENCE});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_words <= 0;
    end else if ((column_local != 2'b00) || (column_remote != 2'b00)) begin
      quiet_words <= 0;
    end else if (quiet_words < 1000) begin
      quiet_words <= quiet_words + 1;
    end
  end

  a_fault_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxm_local_fault && rxm_remote_fault))
  else $error("local and remote fault together");

  a_local_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rxm_local_fault
  ) |-> $past(
      column_local != 2'b00
  ))
  else $error("local fault rose without a local fault ordered set");

  a_remote_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rxm_remote_fault
  ) |-> $past(
      column_remote != 2'b00
  ))
  else $error("remote fault rose without a remote fault ordered set");

  a_fault_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      rxm_local_fault || rxm_remote_fault
  ) |-> $past(
      quiet_words
  ) >= QUIET_WORDS)
  else $error("fault cleared before 128 quiet columns");

  // CRC FEED
  logic exp_in_span;
  logic pre_in_span;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_in_span <= 1'b0;
      pre_in_span <= 1'b0;
    end else begin
      if (rxm_crc_exp_valid) exp_in_span <= !rxm_crc_exp_last;
      if (rxm_crc_pre_valid) pre_in_span <= !rxm_crc_pre_last;
    end
  end

  a_crc_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxm_crc_exp_valid && rxm_crc_pre_valid))
  else $error("both CRC engines fed in one cycle");

  a_crc_exp_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_crc_exp_valid |-> (rxm_crc_exp_first == !exp_in_span))
  else $error("express CRC span does not start with first");

  // A continuation carries on the running CRC of its frame.
  a_crc_pre_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_crc_pre_valid |-> (rxm_crc_pre_first == (!pre_in_span && !strip_cont)))
  else $error("preemptable CRC span does not start with first, or a continuation restarts it");

  a_crc_exp_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_crc_exp_valid && !rxm_crc_exp_last |-> rxm_crc_exp_lane == 3'd7)
  else $error("express CRC word before last is partial");

  a_crc_pre_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxm_crc_pre_valid && !rxm_crc_pre_last |-> rxm_crc_pre_lane == 3'd7)
  else $error("preemptable CRC word before last is partial");

  a_crc_exp_done :
  assert property (@(posedge clk) disable iff (!rst_n) crc_exp_done == $past(
      rxm_crc_exp_valid && rxm_crc_exp_last, JMM_CRC_LAT
  ))
  else $error("express CRC done not two cycles after last");

  a_crc_pre_done :
  assert property (@(posedge clk) disable iff (!rst_n) crc_pre_done == $past(
      rxm_crc_pre_valid && rxm_crc_pre_last, JMM_CRC_LAT
  ))
  else $error("preemptable CRC done not two cycles after last");

endmodule

// Assertions on the reassembly state of the receive checks
module jmm_rxm_out_chk (
    input logic clk,
    input logic rst_n,
    input logic valid_s5,
    input logic pre_s5,
    input logic first_s5,
    input logic rise_s5,
    input logic open_q,
    input logic accept_q,
    input logic pack_flush,
    input logic pack_new,
    input logic pack_valid,
    input logic pack_end
);

  // A fault rise closes the open frame between mPackets, never inside one.
  a_rise_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rise_s5 |-> !(valid_s5 && pre_s5))
  else $error("fault close meets a preemptable word in the reassembly stage");

  a_accept_open :
  assert property (@(posedge clk) disable iff (!rst_n) accept_q |-> open_q)
  else $error("mPacket accepted with no frame open");

  a_accept_word :
  assert property (@(posedge clk) disable iff (!rst_n) accept_q && valid_s5 && pre_s5 |-> !first_s5)
  else $error("new mPacket while the last one has not ended");

  a_pack_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_flush && !pack_new |-> !pack_valid && !pack_end)
  else $error("flush of the open frame with data of a refused mPacket");

endmodule

// Assertions on the byte packer of the preemptable stream
module jmm_rxm_pack_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pack_valid,
    input logic       pack_new,
    input logic       pack_flush,
    input logic       pack_end,
    input logic [3:0] pack_octets,
    input logic [3:0] hold_octets_q,
    input logic       tail_q
);

  a_tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_q |-> !pack_valid && !pack_flush && !pack_end)
  else $error("packer input in the cycle of a tail beat");

  a_hold_range :
  assert property (@(posedge clk) disable iff (!rst_n) hold_octets_q <= 4'd8)
  else $error("held octet count out of range");

  a_octets_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_valid |-> (pack_octets >= 4'd1) && (pack_octets <= 4'd8))
  else $error("packer word octet count out of range");

  // An open frame always keeps at least one octet back for its tlast beat.
  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_valid && !pack_new |-> (hold_octets_q != 4'd0) && !tail_q)
  else $error("continuation appended to an empty hold");

endmodule

// FORMAL PROPERTIES
// Reassembly order at the ports. A preemptable frame may be delivered good
// only after one SMD-S(n) mPacket and SMD-C(n) continuations with fragment
// counts 0, 1, 2, 3, 0 ... in sequence, each ended by /T/, the last with the
// FCS of all the frame's data. The CRC here is computed from the received
// octets, so unlike the proof it also covers the CRC engines.
module jmm_rxm_order_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] xgmii_rxd,
    input logic [ 7:0] xgmii_rxc,
    input logic [13:0] csr_max_frame_len,
    input logic        rxp_tvalid,
    input logic        rxp_tlast,
    input logic [95:0] rxp_tuser,
    input logic        rxm_local_fault,
    input logic        rxm_remote_fault
);

  `include "jmm_defs.vh"
  `include "rx/jmm_wire_codes.svh"

  // A fault rise closes the open frame in wire order, which the ports show
  // only some cycles later, so frames open near a rise are not judged.
  localparam int FAULT_WINDOW = 24;

  typedef struct packed {
    logic good;
    logic open;
    logic judged;
  } listed_t;

  function automatic logic [31:0] crc_octet(input logic [31:0] state, input logic [7:0] octet);
    logic [31:0] next;
    next = state ^ {24'd0, octet};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? (next >> 1) ^ 32'hEDB8_8320 : next >> 1;
    end
    return next;
  endfunction

  function automatic logic [1:0] count_of(input logic [7:0] smd);
    case (smd)
      WIRE_SMD_S1, WIRE_SMD_C1: return 2'd1;
      WIRE_SMD_S2, WIRE_SMD_C2: return 2'd2;
      WIRE_SMD_S3, WIRE_SMD_C3: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  listed_t listed[$];
  logic in_packet;
  int position;
  logic [7:0] octet6;
  logic [7:0] octet7;
  logic [7:0] delay[$];  // CRC field candidates, oldest first
  logic [31:0] packet_crc;
  logic [31:0] frame_crc;
  logic open;
  logic [1:0] open_count;
  logic [1:0] expect_frag;
  int frame_octets;
  int since_fault;
  logic fault_prior;
  logic delivered_good;
  logic delivered_judged;
  logic delivered_ok;
  logic delivered_owed;

  // WIRE DELAY
  // The over-length check takes MAX_FRAME_LEN three cycles after the word
  // that ends the mPacket, so the wire and the fault levels are walked that
  // many cycles late.
  localparam int LENGTH_DELAY = 3;

  logic [63:0] rxd_delay [LENGTH_DELAY];
  logic [ 7:0] rxc_delay [LENGTH_DELAY];
  logic        fault_delay[LENGTH_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LENGTH_DELAY; stage++) begin
        rxd_delay[stage]   <= {8{WIRE_IDLE}};
        rxc_delay[stage]   <= 8'hFF;
        fault_delay[stage] <= 1'b0;
      end
    end else begin
      rxd_delay[0]   <= xgmii_rxd;
      rxc_delay[0]   <= xgmii_rxc;
      fault_delay[0] <= rxm_local_fault || rxm_remote_fault;
      for (int stage = 1; stage < LENGTH_DELAY; stage++) begin
        rxd_delay[stage]   <= rxd_delay[stage-1];
        rxc_delay[stage]   <= rxc_delay[stage-1];
        fault_delay[stage] <= fault_delay[stage-1];
      end
    end
  end

  wire [63:0] wire_rxd = rxd_delay[LENGTH_DELAY-1];
  wire [ 7:0] wire_rxc = rxc_delay[LENGTH_DELAY-1];
  wire fault_level = fault_delay[LENGTH_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    logic    [ 7:0] octet;
    logic           control;
    logic           start;
    logic           normal;
    int             after_header;
    logic    [31:0] field;
    logic           fcs_end;
    logic           mcrc_end;
    logic           tail_open;
    listed_t        entry;
    if (!rst_n) begin
      listed.delete();
      delay.delete();
      in_packet = 1'b0;
      position = 0;
      open = 1'b0;
      open_count = 2'd0;
      expect_frag = 2'd0;
      frame_octets = 0;
      packet_crc = 32'hFFFF_FFFF;
      frame_crc = 32'hFFFF_FFFF;
      since_fault      <= FAULT_WINDOW;
      fault_prior      <= 1'b0;
      delivered_good   <= 1'b0;
      delivered_judged <= 1'b0;
      delivered_ok     <= 1'b1;
      delivered_owed   <= 1'b1;
    end else begin
      // Deliveries first, as a frame ends on the wire long before its tlast
      delivered_good   <= 1'b0;
      delivered_judged <= 1'b0;
      delivered_ok     <= 1'b1;
      delivered_owed   <= 1'b1;
      if (rxp_tvalid && rxp_tlast) begin
        delivered_owed <= listed.size() != 0;
        if (listed.size() != 0) begin
          entry = listed.pop_front();
          delivered_good   <= !rxp_tuser[0];
          delivered_judged <= entry.judged;
          delivered_ok     <= entry.good && !entry.open;
        end
      end

      fault_prior <= fault_level;
      if (fault_level && !fault_prior) since_fault <= 0;
      else if (since_fault < FAULT_WINDOW) since_fault <= since_fault + 1;
      tail_open = listed.size() != 0 && listed[$].open;
      if (tail_open && (fault_level || since_fault < FAULT_WINDOW)) listed[$].judged = 1'b0;

      for (int lane = 0; lane < 8; lane++) begin
        octet   = wire_rxd[lane*8+:8];
        control = wire_rxc[lane];
        start   = control && octet == WIRE_START && (lane == 0 || lane == 4);
        if (in_packet && !control) begin
          if (position == 6) octet6 = octet;
          if (position == 7) octet7 = octet;
          if (position >= 8) begin
            delay.push_back(octet);
            if (delay.size() > 4) packet_crc = crc_octet(packet_crc, delay.pop_front());
          end
          position = position + 1;
          if (position == 8) begin
            packet_crc = (octet6 inside {WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3}) ?
                frame_crc : 32'hFFFF_FFFF;
          end
        end else if (in_packet) begin
          // END OF AN MPACKET
          in_packet = 1'b0;
          normal = octet == WIRE_TERM;
          after_header = position - 8;
          field = '0;
          if (delay.size() == 4) field = {delay[3], delay[2], delay[1], delay[0]};
          fcs_end   = normal && after_header >= 4 && field == ~packet_crc;
          mcrc_end  = normal && after_header >= 4 && field == (~packet_crc ^ WIRE_MCRC_XOR);
          tail_open = listed.size() != 0 && listed[$].open;
          if (position >= 8 && octet6 == WIRE_PREAMBLE &&
              octet7 inside {WIRE_SMD_S0, WIRE_SMD_S1, WIRE_SMD_S2, WIRE_SMD_S3}) begin
            if (tail_open) begin
              listed[$].good = 1'b0;
              listed[$].open = 1'b0;
            end
            frame_octets = after_header - 4;
            entry.good = fcs_end && after_header >= 64 &&
                frame_octets + 4 <= int'(csr_max_frame_len);
            entry.open = mcrc_end && after_header >= 64 &&
                frame_octets + 4 <= int'(csr_max_frame_len);
            entry.judged = !fault_level && since_fault >= FAULT_WINDOW;
            listed.push_back(entry);
            open = entry.open;
            open_count = count_of(octet7);
            expect_frag = 2'd0;
            frame_crc = packet_crc;
          end else if (position >= 8 &&
                       octet6 inside {WIRE_SMD_C0, WIRE_SMD_C1, WIRE_SMD_C2, WIRE_SMD_C3} &&
                       octet7 inside {WIRE_FRAG_0, WIRE_FRAG_1, WIRE_FRAG_2, WIRE_FRAG_3} && open) begin
            if (after_header > 4) frame_octets = frame_octets + after_header - 4;
            if (count_of(
                    octet6
                ) == open_count && count_of(
                    octet7
                ) == expect_frag && (fcs_end || mcrc_end) &&
                    frame_octets + 4 <= int'(csr_max_frame_len)) begin
              open = mcrc_end;
              expect_frag = expect_frag + 2'd1;
              frame_crc = packet_crc;
              if (tail_open) begin
                listed[$].good = fcs_end;
                listed[$].open = mcrc_end;
              end
            end else begin
              open = 1'b0;
              if (tail_open) begin
                listed[$].good = 1'b0;
                listed[$].open = 1'b0;
              end
            end
          end
          if (start) begin
            in_packet = 1'b1;
            position  = 1;
          end
        end else if (start) begin
          in_packet = 1'b1;
          position  = 1;
        end
        if (start) delay.delete();
      end
    end
  end

  a_order_listed :
  assert property (@(posedge clk) disable iff (!rst_n) delivered_owed)
  else $error("preemptable frame delivered with no SMD-S mPacket ahead of it");

  a_order_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      delivered_good && delivered_judged |-> delivered_ok)
  else $error("preemptable frame delivered good against its mPacket order or CRC");

endmodule
