// Formal harness of the transmit merge, express wait bound and fragment rules
module jmm_txm_formal #(
    parameter integer AFS     = 0,    // addFragSize of this proof
    parameter integer MAX_LEN = 256,  // reduced maximum frame length, octets with FCS
    parameter integer GAPS    = 1,    // 0 keeps both client streams free of gaps
    parameter integer WAIT    = 0,    // 1 keeps only the express wait properties
    parameter integer LAST    = 63    // last cycle of an express announcement, 63 for any
) (
    input logic        clk,
    input logic        rst_n,
    input logic        exp_go,         // announce a new express frame
    input logic [13:0] exp_len,
    input logic        exp_more,       // present the next express beat
    input logic        pre_go,         // offer a new preemptable frame
    input logic [13:0] pre_len,
    input logic        pre_more,       // present the next preemptable beat
    input logic [13:0] max_frame_len,  // held, see below
    input logic        hold,
    input logic        send_verify,
    input logic        send_respond,
    input logic        crc_exp_done,
    input logic        crc_pre_done
);

  `include "jmm_defs.vh"
  `include "rx/jmm_wire_codes.svh"

  // Wire bound of the specification plus the 12 cycles of pipeline
  localparam integer FRAG = 64 * (1 + AFS);
  localparam integer TARGET = (FRAG + 86 + 7) / 8 + 12;
  localparam integer WORST = TARGET - 8;  // worst case of the design
  localparam integer MAX_DATA = MAX_LEN - 4;

  // RESET AND HELD SETTINGS
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  logic [5:0] cycle = 6'd0;  // cycles from reset, held at 63
  always @(posedge clk) if (cycle != 6'd63) cycle <= cycle + 6'd1;

  logic [13:0] max_first;
  always @(posedge clk) if (!started) max_first <= max_frame_len;

  always @(*) begin
    assume (started || !rst_n);
    assume (!started || rst_n);
    assume (max_frame_len >= 14'd64 && max_frame_len <= MAX_LEN[13:0]);
    if (started) assume (max_frame_len == max_first);
    assume (exp_len >= 14'd1 && exp_len <= MAX_DATA[13:0]);
    assume (pre_len >= 14'd1 && pre_len <= MAX_DATA[13:0]);
  end

  // CLIENT STREAMS
  // The class selector is modelled at the merge ports. An express frame is
  // announced on the pending request SELECT_LATENCY cycles after instant (a).
  // From the cycle after that, the first cycle with start permission takes
  // its first beat, which is offered in the next cycle, as the selector does. A preemptable first beat may be
  // offered in any cycle after one with start permission. Later beats may
  // come with gaps, tkeep and tlast follow the length in tuser.
  localparam integer SELECT_LATENCY = 1;

  logic exp_pending_q;  // announced, first beat not yet taken
  logic exp_offer_ok;  // the selector has judged the frame eligible
  logic exp_offer_ok_q;
  logic exp_active, pre_active;  // a frame is being presented
  logic exp_first, pre_first;  // the beat presented is the first
  logic exp_valid, pre_valid;
  logic [13:0] exp_frame_len, pre_frame_len;
  logic [5:0] exp_beat, pre_beat;

  logic txm_exp_tready, txm_pre_tready, txm_exp_start_ok, txm_pre_start_ok;
  logic exp_ok_q, pre_ok_q;

  wire [5:0] exp_last_beat = 6'((exp_frame_len - 14'd1) >> 3);
  wire [13:0] pre_now_len = pre_active ? pre_frame_len : pre_len;
  wire [5:0] pre_last_beat = 6'((pre_now_len - 14'd1) >> 3);
  wire exp_tlast = exp_beat == exp_last_beat;
  wire pre_tlast = pre_beat == pre_last_beat;
  wire [3:0] exp_tail = 4'(exp_frame_len - {exp_last_beat, 3'b000});
  wire [3:0] pre_tail = 4'(pre_now_len - {pre_last_beat, 3'b000});
  wire [7:0] exp_tkeep = exp_tlast ? 8'(9'h0FF >> (4'd8 - exp_tail)) : 8'hFF;
  wire [7:0] pre_tkeep = pre_tlast ? 8'(9'h0FF >> (4'd8 - pre_tail)) : 8'hFF;
  wire exp_take = exp_valid && txm_exp_tready;
  wire pre_take = pre_valid && txm_pre_tready;

  // The next frame is announced only after the tlast beat of the previous
  // one has been taken, and its first beat follows the permission.
  wire exp_announce = exp_go && !exp_pending_q && !exp_active && cycle <= LAST[5:0];
  wire exp_offer_now = exp_pending_q && exp_offer_ok_q && exp_ok_q;
  assign exp_valid = exp_active ? (exp_first || exp_more) : exp_offer_now;
  wire pre_offer_now = pre_go && !pre_active && pre_ok_q;
  assign pre_valid = pre_active ? (pre_first || pre_more) : pre_offer_now;
  wire exp_head = exp_active ? exp_first : exp_offer_now;  // the first beat is presented
  wire pre_head = pre_active ? pre_first : pre_offer_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_pending_q  <= 1'b0;
      exp_offer_ok   <= 1'b0;
      exp_offer_ok_q <= 1'b0;
      exp_active     <= 1'b0;
      exp_first      <= 1'b0;
      exp_beat       <= 6'd0;
      exp_frame_len  <= 14'd1;
      exp_ok_q       <= 1'b0;
      pre_active     <= 1'b0;
      pre_first      <= 1'b0;
      pre_beat       <= 6'd0;
      pre_frame_len  <= 14'd1;
      pre_ok_q       <= 1'b0;
    end else begin
      exp_ok_q <= txm_exp_start_ok;
      exp_offer_ok_q <= exp_offer_ok && !exp_announce;
      pre_ok_q <= txm_pre_start_ok;

      if (exp_announce) begin
        exp_pending_q <= 1'b1;
        exp_offer_ok  <= 1'b0;
        exp_frame_len <= exp_len;
      end else if (exp_pending_q) begin
        exp_offer_ok <= 1'b1;
      end
      if (exp_take) begin
        if (exp_head) exp_pending_q <= 1'b0;
        exp_first <= 1'b0;
        if (exp_tlast) begin
          exp_active <= 1'b0;
          exp_beat   <= 6'd0;
        end else begin
          exp_active <= 1'b1;
          exp_beat   <= exp_beat + 6'd1;
        end
      end else if (!exp_active && exp_offer_now) begin
        exp_active <= 1'b1;
        exp_first  <= 1'b1;
      end

      if (!pre_active && pre_offer_now) pre_frame_len <= pre_len;
      if (pre_take) begin
        pre_first <= 1'b0;
        if (pre_tlast) begin
          pre_active <= 1'b0;
          pre_beat   <= 6'd0;
        end else begin
          pre_active <= 1'b1;
          pre_beat   <= pre_beat + 6'd1;
        end
      end else if (!pre_active && pre_offer_now) begin
        pre_active <= 1'b1;
        pre_first  <= 1'b1;
      end
    end
  end

  // A beat once offered stays until it is taken.
  logic exp_held, pre_held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_held <= 1'b0;
      pre_held <= 1'b0;
    end else begin
      exp_held <= exp_valid && !txm_exp_tready;
      pre_held <= pre_valid && !txm_pre_tready;
    end
  end
  always @(*) begin
    if (exp_held) assume (exp_valid);
    if (pre_held) assume (pre_valid);
    if (GAPS == 0) assume (exp_more && pre_more);
  end

  // DESIGN
  logic [63:0] xgmii_txd;
  logic [ 7:0] xgmii_txc;
  logic [ 9:0] txm_events;

  // verilator lint_off PINCONNECTEMPTY
  jmm_txm u_txm (
      .clk              (clk),
      .rst_n            (rst_n),
      .tas_exp_tdata    (64'd0),
      .tas_exp_tkeep    (exp_tkeep),
      .tas_exp_tvalid   (exp_valid),
      .tas_exp_tlast    (exp_tlast),
      .tas_exp_tuser    ({18'd0, exp_head ? exp_frame_len : 14'd0}),
      .tas_exp_gap      (1'b0),
      .txm_exp_tready   (txm_exp_tready),
      .txm_exp_start_ok (txm_exp_start_ok),
      .tas_exp_pending  (exp_pending_q),
      .tas_pre_tdata    (64'd0),
      .tas_pre_tkeep    (pre_tkeep),
      .tas_pre_tvalid   (pre_valid),
      .tas_pre_tlast    (pre_tlast),
      .tas_pre_tuser    ({18'd0, pre_head ? pre_now_len : 14'd0}),
      .tas_pre_gap      (1'b0),
      .txm_pre_tready   (txm_pre_tready),
      .txm_pre_start_ok (txm_pre_start_ok),
      .tas_hold         (hold),
      .csr_add_frag_size(AFS[1:0]),
      .csr_max_frame_len(max_frame_len),
      .vfy_pre_active   (1'b1),
      .vfy_send_verify  (send_verify),
      .vfy_send_respond (send_respond),
      .txm_verify_sent  (),
      .txm_respond_sent (),
      .rxm_local_fault  (1'b0),
      .rxm_remote_fault (1'b0),
      .txm_crc_exp_valid(),
      .txm_crc_exp_first(),
      .txm_crc_exp_last (),
      .txm_crc_exp_lane (),
      .txm_crc_exp_data (),
      .crc_exp_done     (crc_exp_done),
      .crc_exp_fcs      (32'd0),
      .txm_crc_pre_valid(),
      .txm_crc_pre_first(),
      .txm_crc_pre_last (),
      .txm_crc_pre_lane (),
      .txm_crc_pre_data (),
      .crc_pre_done     (crc_pre_done),
      .crc_pre_fcs      (32'd0),
      .crc_pre_mcrc     (32'd0),
      .xgmii_txd        (xgmii_txd),
      .xgmii_txc        (xgmii_txc),
      .txm_ts_valid     (),
      .txm_ts_lane      (),
      .txm_ts_tag       (),
      .txm_events       (txm_events)
  );
  // verilator lint_on PINCONNECTEMPTY

  // WIRE WORDS
  // The monitor judges the word of the previous cycle, whose SMD may sit in
  // the word of this cycle.
  logic [63:0] word_d;
  logic [7:0] word_c;
  logic arrive;  // the pending request rose
  logic pending_prior;
  logic frag_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_d <= {8{WIRE_IDLE}};
      word_c <= 8'hFF;
      arrive <= 1'b0;
      pending_prior <= 1'b0;
      frag_end <= 1'b0;
    end else begin
      word_d <= xgmii_txd;
      word_c <= xgmii_txc;
      arrive <= exp_pending_q && !pending_prior;
      pending_prior <= exp_pending_q;
      frag_end <= txm_events[JMM_TXEV_FRAG];
    end
  end

  function automatic logic [7:0] octet(input logic [63:0] word, input integer lane);
    octet = word[lane*8+:8];
  endfunction

  wire start_lane0 = word_c[0] && octet(word_d, 0) == WIRE_START;
  wire start_lane4 = word_c[4] && octet(word_d, 4) == WIRE_START;
  wire [7:0] header6 = start_lane0 ? octet(word_d, 6) : octet(xgmii_txd, 2);
  wire [7:0] header7 = start_lane0 ? octet(word_d, 7) : octet(xgmii_txd, 3);
  wire header = start_lane0 || start_lane4;
  wire smd_c = header6 == WIRE_SMD_C0 || header6 == WIRE_SMD_C1 || header6 == WIRE_SMD_C2 ||
      header6 == WIRE_SMD_C3;
  wire smd_s = header6 == WIRE_PREAMBLE && (header7 == WIRE_SMD_S0 || header7 == WIRE_SMD_S1 ||
      header7 == WIRE_SMD_S2 || header7 == WIRE_SMD_S3);
  wire express_start = header && header6 == WIRE_PREAMBLE && header7 == WIRE_SMD_E;

  logic term, error_octet;
  logic [3:0] data_octets;
  always @(*) begin
    term = 1'b0;
    error_octet = 1'b0;
    data_octets = 4'd0;
    for (int lane = 0; lane < 8; lane++) begin
      if (word_c[lane] && octet(word_d, lane) == WIRE_TERM) term = 1'b1;
      if (word_c[lane] && octet(word_d, lane) == WIRE_ERROR) error_octet = 1'b1;
      if (!word_c[lane]) data_octets = data_octets + 4'd1;
    end
  end

  // EXPRESS WAIT
  // An express frame waits to the cycle of its /S/ word from the later of
  // instant (a) and instant (b). Instant (b) is the cycle after the previous
  // express /T/, or after an /E/ end the cycle after its tlast beat was taken.
  // Frames are announced here only once the previous tlast beat was taken,
  // so after an /E/ end instant (a) is the later one, and the wait may run
  // while that frame is still on the wire. Instants are judged cycle numbers.
  logic [1:0] waiting;  // frames arrived and not started
  logic on_wire;  // express frame between its /S/ and its /T/
  logic wire_error;  // the express frame on the wire has sent /E/
  logic [7:0] judged_cycle;
  logic [7:0] first_a;  // instant (a) of the oldest waiting frame
  logic [7:0] second_a;
  logic [7:0] previous_b;  // instant (b) after a /T/ without /E/

  // Instant (a) lies SELECT_LATENCY cycles before the rise of the request.
  wire [1:0] waiting_now = waiting + {1'b0, arrive};
  wire [7:0] arrive_a = judged_cycle - SELECT_LATENCY[7:0];
  wire [7:0] first_now = (waiting == 2'd0) ? arrive_a : first_a;
  wire [7:0] second_now = (waiting == 2'd1) ? arrive_a : second_a;
  wire error_end = wire_error || (on_wire && error_octet);
  wire [7:0] wait_from = (error_end || first_now > previous_b) ? first_now : previous_b;
  wire counting = waiting_now != 2'd0 && (!on_wire || error_end);
  wire [6:0] wait_now = counting ? 7'(judged_cycle - wait_from) : 7'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting      <= 2'd0;
      on_wire      <= 1'b0;
      wire_error   <= 1'b0;
      judged_cycle <= 8'd4;
      first_a      <= 8'd0;
      second_a     <= 8'd0;
      previous_b   <= 8'd0;
    end else begin
      waiting      <= waiting_now - {1'b0, express_start};
      judged_cycle <= judged_cycle + 8'd1;
      first_a      <= express_start ? second_now : first_now;
      second_a     <= second_now;
      if (express_start) begin
        on_wire    <= 1'b1;
        wire_error <= 1'b0;
      end else if (term) begin
        on_wire    <= 1'b0;
        wire_error <= 1'b0;
        if (on_wire && !error_end) previous_b <= judged_cycle + 8'd1;
      end else if (on_wire && error_octet) begin
        wire_error <= 1'b1;
      end
    end
  end

  // MPACKETS ON THE WIRE
  logic packet_open;
  logic packet_cont;  // continuation mPacket
  logic packet_pre;  // first or continuation mPacket
  logic packet_error;
  logic [8:0] packet_octets;  // data-coded octets from /S/ on, header included
  logic paused;  // last preemptable mPacket ended with its mCRC

  wire [8:0] octets_now = (header ? 9'd0 : packet_octets) + {5'd0, data_octets};
  wire open_now = header || packet_open;
  wire cont_now = header ? smd_c : packet_cont;
  wire pre_now = header ? (smd_c || smd_s) : packet_pre;
  wire error_now = !header && packet_error || error_octet;
  wire packet_end = open_now && term;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open   <= 1'b0;
      packet_cont   <= 1'b0;
      packet_pre    <= 1'b0;
      packet_error  <= 1'b0;
      packet_octets <= 9'd0;
      paused        <= 1'b0;
    end else begin
      packet_open   <= open_now && !term;
      packet_cont   <= cont_now;
      packet_pre    <= pre_now;
      packet_error  <= error_now;
      packet_octets <= (octets_now > 9'd300) ? 9'd300 : octets_now;
      if (packet_end && frag_end) paused <= 1'b1;
      else if (header && smd_c) paused <= 1'b0;
    end
  end

  // Header and CRC of an mPacket are 11 data-coded octets. A continuation
  // ended by /E/ after an underrun may be short, so only CRC ends are judged.
  localparam integer HEADER_CRC = 11;
  localparam integer MIN_REST = 60;

  // REACHABILITY, checked apart in cover mode
  always @(posedge clk) begin
    if (started && rst_n) begin
      c_express : cover (express_start && wait_now > 7'd8);
      c_cut : cover (packet_end && frag_end);
      c_resume : cover (header && smd_c);
      c_worst : cover (counting && wait_now == WORST[6:0]);
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started && rst_n) begin
      p_wait_bound : assert (!counting || wait_now <= TARGET[6:0]);
      p_express_owed : assert (!express_start || (waiting_now != 2'd0 && !on_wire));
      if (WAIT != 0) begin
        p_wait_worst : assert (!counting || wait_now <= WORST[6:0]);
      end else begin
        p_frag_minimum :
        assert (!(packet_end && frag_end) ||
            (pre_now && !error_now && octets_now >= 9'(FRAG + HEADER_CRC)));
        p_frag_rest :
        assert (!(packet_end && !frag_end && cont_now && !error_now) ||
            octets_now >= 9'(MIN_REST + HEADER_CRC));
        p_cont_paused : assert (!(header && smd_c) || paused);
        p_start_not_paused : assert (!(header && smd_s) || !paused);
      end
    end
  end

endmodule
