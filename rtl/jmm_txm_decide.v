// Transmit decision: frame selection, fragment cut, word slots, gap and start permission
module jmm_txm_decide (
    input wire clk,
    input wire rst_n,

    // EXPRESS CLIENT
    input  wire        exp_head_valid,
    input  wire [13:0] exp_head_len,
    input  wire        exp_head_tsreq,
    input  wire [15:0] exp_head_tag,
    input  wire        exp_word_valid,
    input  wire [63:0] exp_word_data,
    input  wire        exp_word_last,
    input  wire        exp_word_limit,
    input  wire [ 3:0] exp_word_count,
    input  wire        exp_word_gap,
    input  wire        exp_word_bad,
    input  wire        exp_rem_le16,
    input  wire        exp_frame_waiting,
    input  wire        exp_first_offer,
    output wire        exp_frame_start,
    output wire        frame_over,
    output wire [13:0] exp_limit_len,
    output wire        exp_word_pull,
    output wire        exp_frame_abort,

    // PREEMPTABLE CLIENT
    input  wire        pre_head_valid,
    input  wire [13:0] pre_head_len,
    input  wire        pre_word_valid,
    input  wire [63:0] pre_word_data,
    input  wire        pre_word_last,
    input  wire        pre_word_limit,
    input  wire [ 3:0] pre_word_count,
    input  wire        pre_word_gap,
    input  wire        pre_word_bad,
    input  wire        pre_rem_le16,
    input  wire        pre_rem_cut,
    input  wire        pre_frame_waiting,
    input  wire        pre_first_offer,
    output wire        pre_frame_start,
    output wire [13:0] pre_limit_len,
    output wire        pre_word_pull,
    output wire        pre_frame_abort,
    output wire        pre_frame_drop,

    // MERGE CONTROL
    input  wire        tas_exp_pending,
    input  wire        tas_hold,
    input  wire [ 1:0] csr_add_frag_size,
    input  wire [13:0] csr_max_frame_len,
    input  wire        vfy_pre_active,
    input  wire        vfy_send_verify,
    input  wire        vfy_send_respond,
    input  wire        rxm_local_fault,
    input  wire        rxm_remote_fault,
    output wire        link_down,
    output wire        txm_exp_start_ok,
    output wire        txm_pre_start_ok,
    input  wire        txm_verify_sent,
    input  wire        txm_respond_sent,
    output reg         hold_event,

    // CRC ENGINES
    output reg       txm_crc_exp_valid,
    output reg       txm_crc_pre_valid,
    output reg       crc_first_s1,
    output reg       crc_last_s1,
    output reg [2:0] crc_lane_s1,

    // WORD SLOT
    output reg        slot_head_s1,
    output reg        slot_word_s1,
    output reg        slot_end_s1,
    output reg        slot_error_s1,
    output reg [ 3:0] slot_count_s1,
    output reg [63:0] slot_data_s1,
    output reg [15:0] slot_header_s1,  // header octets 6 and 7
    output reg        slot_mcrc_s1,
    output reg        slot_shift_s1,
    output reg        slot_direct_s1,
    output reg [ 1:0] slot_fcs_s1,
    output reg        slot_tsreq_s1,
    output reg [15:0] slot_tag_s1,
    output reg [ 2:0] slot_event_s1
);

  // The shared include files hold constants for every unit.
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  `include "jmm_clause99.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] SOURCE_EXP = 2'd0;
  localparam [1:0] SOURCE_PRE = 2'd1;
  localparam [1:0] SOURCE_VERIFY = 2'd2;
  localparam [1:0] SOURCE_RESPOND = 2'd3;

  localparam [1:0] FCS_EXP = 2'd0;
  localparam [1:0] FCS_PRE = 2'd1;
  localparam [1:0] FCS_CONST = 2'd2;

  localparam [2:0] EVENT_NONE = 3'd0;
  localparam [2:0] EVENT_FRAME = 3'd1;
  localparam [2:0] EVENT_ERROR = 3'd2;
  localparam [2:0] EVENT_UNDERRUN = 3'd3;
  localparam [2:0] EVENT_VERIFY = 3'd4;
  localparam [2:0] EVENT_RESPOND = 3'd5;
  localparam [2:0] EVENT_FRAG = 3'd6;

  localparam [2:0] VERIFY_LAST_WORD = 3'd7;  // 60 octets in eight words
  localparam [3:0] VERIFY_LAST_COUNT = 4'd4;
  localparam [3:0] ERROR_TERM = 4'd1;  // /E/ then /T/
  localparam [3:0] CRC_TERM = 4'd4;  // four CRC octets then /T/
  localparam [JMM_LEN_W-1:0] MIN_DATA = JMM_MIN_DATA_OCTETS[JMM_LEN_W-1:0];
  localparam [JMM_LEN_W:0] CRC_OCTETS = JMM_CRC_OCTETS[JMM_LEN_W:0];

  // GAP PLAN
  // A frame sits 8 octets after its slots with shift 0 (start in lane 0) and
  // 4 octets after them with shift 1 (lane 4), so the last octet of every
  // slot leaves the same cycle after its decision. An express frame placed
  // after an idle slot goes direct, in lane 0 with no offset, one cycle ahead
  // of a shift-0 frame. Its words leave a cycle earlier, which no cut sees
  // because express frames are never cut. The function takes the /T/
  // position within the last slot and returns the next /S/ position, in units
  // of four octets from the start of that slot, at the lane-0 or lane-4
  // boundary that keeps the deficit idle count within 0..3.
  function [3:0] next_start;
    input shift;
    input direct;
    input [3:0] term;
    input [1:0] deficit;
    begin
      next_start = {2'b00, !shift && !direct, shift && !direct} + {2'b00, term[3:2]} +
          ((({1'b0, deficit} + {1'b0, term[1:0]}) > 3'd3) ? 4'd4 : 4'd3);
    end
  endfunction

  // LINK STATE AND LENGTH LIMIT
  // A frame is judged with MAX_FRAME_LEN of the cycle in which its first beat
  // was taken at the class port. The merge is told of that beat only when it
  // arrives here in the next cycle, so each client's limit follows the
  // register one cycle late and is frozen from then until the head is placed.
  // A beat offered in the first cycle after reset was taken in reset, so the
  // limits load in that cycle whatever is waiting.
  reg                  link_down_q;
  reg                  limit_armed_q;
  reg  [JMM_LEN_W-1:0] exp_data_limit_q;  // longest data without FCS
  reg  [JMM_LEN_W-1:0] exp_limit_len_q;  // data sent of an over-length frame
  reg  [JMM_LEN_W-1:0] pre_data_limit_q;
  reg  [JMM_LEN_W-1:0] pre_limit_len_q;

  wire [  JMM_LEN_W:0] limit_diff = {1'b0, csr_max_frame_len} - CRC_OCTETS;
  wire [JMM_LEN_W-1:0] data_limit = limit_diff[JMM_LEN_W] ? {JMM_LEN_W{1'b0}} :
      limit_diff[JMM_LEN_W-1:0];
  wire [JMM_LEN_W-1:0] data_limit_words = {data_limit[JMM_LEN_W-1:3], 3'b000};

  assign link_down     = link_down_q;
  assign exp_limit_len = exp_limit_len_q;
  assign pre_limit_len = pre_limit_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_down_q      <= 1'b1;
      limit_armed_q    <= 1'b0;
      exp_data_limit_q <= {JMM_LEN_W{1'b0}};
      exp_limit_len_q  <= {JMM_LEN_W{1'b0}};
      pre_data_limit_q <= {JMM_LEN_W{1'b0}};
      pre_limit_len_q  <= {JMM_LEN_W{1'b0}};
    end else begin
      link_down_q   <= rxm_local_fault || rxm_remote_fault;
      limit_armed_q <= 1'b1;
      if (!exp_frame_waiting || !limit_armed_q) begin
        exp_data_limit_q <= data_limit;
        exp_limit_len_q  <= data_limit_words;
      end
      if (!pre_frame_waiting || !limit_armed_q) begin
        pre_data_limit_q <= data_limit;
        pre_limit_len_q  <= data_limit_words;
      end
    end
  end

  // DECISION STATE
  reg busy_q;  // a frame is emitting its slots
  reg [1:0] source_q;
  reg over_q;  // over-length frame open
  reg first_word_q;
  reg abort_next_q;  // over-length frame ends after its limit word
  reg [1:0] gap_q;  // slots left before the next head may be placed
  reg late_q;  // the wire was free and nothing started
  reg [3:0] plan_start_q;  // next head position if the open frame ends normally
  reg shift_q;  // shift of the open frame
  reg direct_q;  // open frame placed direct
  reg next_shift_q;
  reg [1:0] deficit_q;
  reg [1:0] frame_count_q;
  reg [2:0] verify_word_q;
  reg verify_flight_q;  // verify or respond sent, level not yet dropped
  reg exp_permit_q;
  reg pre_permit_q;
  reg hold_q;

  // PREEMPTABLE FRAME STATE
  // Mode, addFragSize and frame count are latched at the first header and
  // kept while the frame is paused.
  reg paused_q;  // cut, continuation not started yet
  reg pre_mpacket_q;  // frame sent as mPackets
  reg [1:0] pre_afs_q;
  reg [1:0] pre_count_q;  // frame count n
  reg [1:0] frag_count_q;  // fragment count of the next continuation
  reg [3:0] pre_term_q;
  reg pre_over_q;
  reg [4:0] frag_left_q;  // words before the minimum fragment is reached

  assign txm_exp_start_ok = exp_permit_q && !exp_first_offer;
  assign txm_pre_start_ok = pre_permit_q && !pre_first_offer;

  // BOUNDARY CHOICE
  wire free = !busy_q && (gap_q == 2'd0);
  wire boundary = free && !link_down_q;
  wire exp_waiting = tas_exp_pending || exp_frame_waiting;
  wire pre_blocked = exp_waiting || tas_hold;
  wire other_ok = boundary && !exp_head_valid && !pre_blocked;
  wire respond_req = vfy_send_respond && !verify_flight_q;
  wire verify_req = vfy_send_verify && !verify_flight_q;
  wire start_exp = boundary && exp_head_valid;
  wire start_cont = other_ok && paused_q;
  wire start_respond = other_ok && !paused_q && respond_req;
  wire start_verify = other_ok && !paused_q && !respond_req && verify_req;
  wire start_pre = other_ok && !paused_q && !respond_req && !verify_req && pre_head_valid;
  wire start_client = start_exp || start_pre;
  wire start_any = start_client || start_cont || start_respond || start_verify;
  wire drop_paused = free && link_down_q && paused_q;
  wire start_shift = next_shift_q && !late_q;
  wire start_direct = start_exp && late_q;

  wire [13:0] head_len = start_exp ? exp_head_len : pre_head_len;
  wire exp_head_over = exp_head_len > exp_data_limit_q;
  wire pre_head_over = pre_head_len > pre_data_limit_q;
  wire head_over = start_exp ? exp_head_over : pre_head_over;
  wire [ 3:0] head_term = (head_len < MIN_DATA) ? CRC_TERM + VERIFY_LAST_COUNT :
      CRC_TERM + {head_len[2:0] == 3'd0, head_len[2:0]};
  wire [3:0] plan_term = start_client ? head_term : start_cont ? pre_term_q :
      CRC_TERM + VERIFY_LAST_COUNT;
  wire [3:0] start_plan = next_start(start_shift, start_direct, plan_term, deficit_q);

  assign frame_over = start_client && head_over;

  // OPEN FRAME WORD
  wire source_exp = source_q == SOURCE_EXP;
  wire source_vfy = source_q[1];
  wire word_valid = source_exp ? exp_word_valid : pre_word_valid;
  wire [63:0] word_data = source_exp ? exp_word_data : pre_word_data;
  wire word_last = source_exp ? exp_word_last : pre_word_last;
  wire word_limit = source_exp ? exp_word_limit : pre_word_limit;
  wire [3:0] word_count = source_exp ? exp_word_count : pre_word_count;
  wire word_gap = source_exp ? exp_word_gap : pre_word_gap;
  wire word_bad = source_exp ? exp_word_bad : pre_word_bad;
  wire        rem_le16 = source_vfy ? (verify_word_q[2:1] == 2'b11) :
      source_exp ? exp_rem_le16 : pre_rem_le16;

  // The first fault in beat order ends the frame: a gap before this beat,
  // then a disagreement of this beat with the length. An over-length frame
  // ends after its limit word whatever the next beat holds.
  wire client_slot = busy_q && !source_vfy;
  wire cut_over = client_slot && abort_next_q;
  wire cut_underrun = client_slot && !abort_next_q && (!word_valid || word_gap);
  wire cut_length = client_slot && !abort_next_q && word_valid && !word_gap && word_bad;
  wire cut_any = cut_underrun || cut_length || cut_over;
  wire client_word = client_slot && !cut_any;
  wire verify_word = busy_q && source_vfy;
  wire verify_end = verify_word && (verify_word_q == VERIFY_LAST_WORD);
  wire end_normal = (client_word && word_last) || verify_end;

  // FRAGMENT CUT
  // The remainder flag comes from the length counter, so a word without
  // tlast ahead can still be the last one that may be cut.
  wire cut_request = (exp_waiting || tas_hold) && !link_down_q;
  wire cut_frag = client_word && (source_q == SOURCE_PRE) && pre_mpacket_q &&
      (frag_left_q == 5'd0) && pre_rem_cut && cut_request;
  wire end_any = end_normal || cut_any || cut_frag;
  wire [3:0] end_count = cut_any ? 4'd0 : verify_word ? VERIFY_LAST_COUNT : word_count;
  wire [3:0] end_term = cut_any ? ERROR_TERM : CRC_TERM + end_count;
  wire [3:0] end_plan = next_start(shift_q, direct_q, end_term, deficit_q);
  wire [1:0] end_gap = (end_plan > 4'd6) ? 2'd2 : (end_plan > 4'd4) ? 2'd1 : 2'd0;

  // CLIENT CONTROL
  assign exp_frame_start = start_exp;
  assign pre_frame_start = start_pre;
  assign exp_word_pull   = client_word && source_exp;
  assign pre_word_pull   = client_word && !source_exp;
  assign exp_frame_abort = cut_any && source_exp;
  assign pre_frame_abort = cut_any && !source_exp;
  assign pre_frame_drop  = drop_paused;

  // START PERMISSION
  // A first beat taken in cycle x must have its head placed by x+3, which
  // gives the window below. The permission drops in a cycle in which a first
  // beat is offered, because a frame committed on it has not been taken yet
  // and a second one would wait behind it.
  wire start_soon = end_any || (busy_q ? (!over_q && rem_le16 && (plan_start_q < 4'd7)) :
      !start_any);
  wire exp_ok = !exp_frame_waiting && (link_down_q || start_soon);
  wire        pre_ok = !pre_frame_waiting && !paused_q &&
      (link_down_q || (start_soon && !pre_blocked && !respond_req && !verify_req));

  // SLOT STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q            <= 1'b0;
      source_q          <= SOURCE_EXP;
      over_q            <= 1'b0;
      first_word_q      <= 1'b0;
      abort_next_q      <= 1'b0;
      gap_q             <= 2'd0;
      late_q            <= 1'b1;
      plan_start_q      <= 4'd4;
      shift_q           <= 1'b0;
      direct_q          <= 1'b0;
      next_shift_q      <= 1'b0;
      deficit_q         <= 2'd0;
      frame_count_q     <= 2'd0;
      verify_word_q     <= 3'd0;
      verify_flight_q   <= 1'b0;
      exp_permit_q      <= 1'b1;
      pre_permit_q      <= 1'b1;
      hold_q            <= 1'b0;
      hold_event        <= 1'b0;
      paused_q          <= 1'b0;
      pre_mpacket_q     <= 1'b0;
      pre_afs_q         <= 2'd0;
      pre_count_q       <= 2'd0;
      frag_count_q      <= 2'd0;
      pre_term_q        <= 4'd0;
      pre_over_q        <= 1'b0;
      frag_left_q       <= 5'd0;
      txm_crc_exp_valid <= 1'b0;
      txm_crc_pre_valid <= 1'b0;
      slot_head_s1      <= 1'b0;
      slot_word_s1      <= 1'b0;
      slot_end_s1       <= 1'b0;
      slot_event_s1     <= EVENT_NONE;
    end else begin
      exp_permit_q <= exp_ok;
      pre_permit_q <= pre_ok;
      txm_crc_exp_valid <= client_word && source_exp;
      txm_crc_pre_valid <= client_word && !source_exp;
      slot_head_s1 <= start_any;
      slot_word_s1 <= client_word || verify_word;
      slot_end_s1 <= end_any;
      hold_q <= tas_hold;
      hold_event <= tas_hold && !hold_q;
      slot_event_s1 <= cut_underrun ? EVENT_UNDERRUN : cut_any ? EVENT_ERROR :
          cut_frag ? EVENT_FRAG : !end_normal ? EVENT_NONE :
          (source_q == SOURCE_VERIFY) ? EVENT_VERIFY :
          (source_q == SOURCE_RESPOND) ? EVENT_RESPOND : EVENT_FRAME;

      if (start_respond || start_verify) begin
        verify_flight_q <= 1'b1;
      end else if (txm_verify_sent || txm_respond_sent) begin
        verify_flight_q <= 1'b0;
      end

      if (link_down_q) begin
        frame_count_q <= 2'd0;
      end else if (start_pre && vfy_pre_active) begin
        frame_count_q <= frame_count_q + 2'd1;
      end

      if (gap_q != 2'd0) begin
        gap_q <= gap_q - 2'd1;
      end

      if (free && !start_any) begin
        late_q <= 1'b1;
      end

      // PAUSE AND RESUME
      if (start_pre) begin
        pre_mpacket_q <= vfy_pre_active;
        pre_afs_q     <= csr_add_frag_size;
        pre_count_q   <= frame_count_q;
        frag_count_q  <= 2'd0;
        pre_term_q    <= head_term;
        pre_over_q    <= frame_over;
      end else if (start_cont) begin
        frag_count_q <= frag_count_q + 2'd1;
      end

      if (cut_frag) begin
        paused_q <= 1'b1;
      end else if (start_cont || drop_paused) begin
        paused_q <= 1'b0;
      end

      if (start_pre) begin
        frag_left_q <= {csr_add_frag_size, 3'b111};
      end else if (start_cont) begin
        frag_left_q <= {pre_afs_q, 3'b111};
      end else if (client_word && (frag_left_q != 5'd0)) begin
        frag_left_q <= frag_left_q - 5'd1;
      end

      if (start_any) begin
        busy_q <= 1'b1;
        source_q      <= start_exp ? SOURCE_EXP : (start_pre || start_cont) ? SOURCE_PRE :
            start_respond ? SOURCE_RESPOND : SOURCE_VERIFY;
        over_q <= start_cont ? pre_over_q : frame_over;
        first_word_q <= !start_cont;
        abort_next_q <= 1'b0;
        shift_q <= start_shift;
        direct_q <= start_direct;
        plan_start_q <= start_plan;
        verify_word_q <= 3'd0;
      end else if (busy_q) begin
        if (client_word || verify_word) begin
          first_word_q  <= 1'b0;
          verify_word_q <= verify_word_q + 3'd1;
        end
        if (client_word && word_limit) begin
          abort_next_q <= 1'b1;
        end
        if (end_any) begin
          busy_q       <= 1'b0;
          gap_q        <= end_gap;
          late_q       <= 1'b0;
          next_shift_q <= end_plan[0];
          deficit_q    <= deficit_q + end_term[1:0];
        end
      end
    end
  end

  // SLOT CONTENTS
  wire [7:0] frame_count_smd = (frame_count_q == 2'd0) ? JMM_SMD_S0 :
      (frame_count_q == 2'd1) ? JMM_SMD_S1 : (frame_count_q == 2'd2) ? JMM_SMD_S2 : JMM_SMD_S3;
  wire [7:0] frame_count_smdc = (pre_count_q == 2'd0) ? JMM_SMD_C0 :
      (pre_count_q == 2'd1) ? JMM_SMD_C1 : (pre_count_q == 2'd2) ? JMM_SMD_C2 : JMM_SMD_C3;
  wire [7:0] frag_count_octet = (frag_count_q == 2'd0) ? JMM_FRAG_0 :
      (frag_count_q == 2'd1) ? JMM_FRAG_1 : (frag_count_q == 2'd2) ? JMM_FRAG_2 : JMM_FRAG_3;
  wire [7:0] start_smd      = start_respond ? JMM_SMD_R : start_verify ? JMM_SMD_V :
      (start_pre && vfy_pre_active) ? frame_count_smd : JMM_SMD_E;
  wire [3:0] slot_count = end_any ? end_count : 4'd8;

  always @(posedge clk) begin
    slot_error_s1 <= cut_any;
    slot_count_s1 <= slot_count;
    slot_data_s1  <= verify_word ? {JMM_DATA_W{1'b0}} : word_data;
    crc_first_s1  <= first_word_q;
    crc_last_s1   <= end_normal || cut_frag;
    slot_mcrc_s1  <= cut_frag;
    crc_lane_s1   <= slot_count[2:0] - 3'd1;

    if (start_any) begin
      slot_shift_s1 <= start_shift;
      slot_direct_s1 <= start_direct;
      slot_tsreq_s1 <= start_exp && exp_head_tsreq;
      slot_tag_s1 <= exp_head_tag;
      slot_fcs_s1 <= start_exp ? FCS_EXP : (start_pre || start_cont) ? FCS_PRE : FCS_CONST;
      slot_header_s1 <= start_cont ? {frag_count_octet, frame_count_smdc} :
          {start_smd, JMM_PREAMBLE};
    end
  end

endmodule
