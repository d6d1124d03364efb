// Transmit MAC merge of the express and preemptable clients
module jmm_txm (
    input wire clk,
    input wire rst_n,

    // EXPRESS CLIENT
    input  wire [63:0] tas_exp_tdata,
    input  wire [ 7:0] tas_exp_tkeep,
    input  wire        tas_exp_tvalid,
    input  wire        tas_exp_tlast,
    input  wire [31:0] tas_exp_tuser,
    input  wire        tas_exp_gap,
    output wire        txm_exp_tready,
    output wire        txm_exp_start_ok,
    input  wire        tas_exp_pending,

    // PREEMPTABLE CLIENT
    input  wire [63:0] tas_pre_tdata,
    input  wire [ 7:0] tas_pre_tkeep,
    input  wire        tas_pre_tvalid,
    input  wire        tas_pre_tlast,
    input  wire [31:0] tas_pre_tuser,
    input  wire        tas_pre_gap,
    output wire        txm_pre_tready,
    output wire        txm_pre_start_ok,
    input  wire        tas_hold,

    // CONFIGURATION AND MERGE CONTROL
    input  wire [ 1:0] csr_add_frag_size,
    input  wire [13:0] csr_max_frame_len,
    input  wire        vfy_pre_active,
    input  wire        vfy_send_verify,
    input  wire        vfy_send_respond,
    output wire        txm_verify_sent,
    output wire        txm_respond_sent,
    input  wire        rxm_local_fault,
    input  wire        rxm_remote_fault,

    // CRC ENGINES
    output wire        txm_crc_exp_valid,
    output wire        txm_crc_exp_first,
    output wire        txm_crc_exp_last,
    output wire [ 2:0] txm_crc_exp_lane,
    output wire [63:0] txm_crc_exp_data,
    input  wire        crc_exp_done,
    input  wire [31:0] crc_exp_fcs,
    output wire        txm_crc_pre_valid,
    output wire        txm_crc_pre_first,
    output wire        txm_crc_pre_last,
    output wire [ 2:0] txm_crc_pre_lane,
    output wire [63:0] txm_crc_pre_data,
    input  wire        crc_pre_done,
    input  wire [31:0] crc_pre_fcs,
    input  wire [31:0] crc_pre_mcrc,

    // XGMII
    output wire [63:0] xgmii_txd,
    output wire [ 7:0] xgmii_txc,

    // TIMESTAMP AND EVENTS
    output wire        txm_ts_valid,
    output wire [ 2:0] txm_ts_lane,
    output wire [15:0] txm_ts_tag,
    output wire [ 9:0] txm_events
);

  // The shared include file holds constants for every unit.
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // READY AFTER RESET
  // Both clients are refused until the first clock after reset, which keeps
  // tready low in reset without a path from the reset net.
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // CLIENT READERS
  wire        link_down;
  wire        frame_over;

  wire        exp_head_valid;
  wire [13:0] exp_head_len;
  wire        exp_head_tsreq;
  wire [15:0] exp_head_tag;
  wire [13:0] exp_limit_len;
  wire        exp_frame_start;
  wire        exp_word_pull;
  wire        exp_frame_abort;
  wire        exp_word_valid;
  wire [63:0] exp_word_data;
  wire        exp_word_last;
  wire        exp_word_limit;
  wire        exp_word_gap;
  wire [ 3:0] exp_word_count;
  wire        exp_word_bad;
  wire        exp_rem_le16;
  wire        exp_frame_waiting;
  wire        exp_first_offer;
  wire        exp_drop_event;

  wire        pre_head_valid;
  wire [13:0] pre_head_len;
  wire [13:0] pre_limit_len;
  wire        pre_frame_start;
  wire        pre_word_pull;
  wire        pre_frame_abort;
  wire        pre_frame_drop;
  wire        pre_rem_cut;
  wire        pre_word_valid;
  wire [63:0] pre_word_data;
  wire        pre_word_last;
  wire        pre_word_limit;
  wire        pre_word_gap;
  wire [ 3:0] pre_word_count;
  wire        pre_word_bad;
  wire        pre_rem_le16;
  wire        pre_frame_waiting;
  wire        pre_first_offer;
  wire        pre_drop_event;

  // Express frames are never cut, and only they carry a timestamp request
  // and tag.
  // verilator lint_off PINCONNECTEMPTY
  jmm_txm_client u_exp (
      .clk          (clk),
      .rst_n        (rst_n),
      .tas_tdata    (tas_exp_tdata),
      .tas_tkeep    (tas_exp_tkeep),
      .tas_tvalid   (tas_exp_tvalid),
      .tas_tlast    (tas_exp_tlast),
      .tas_tuser    (tas_exp_tuser),
      .tas_gap      (tas_exp_gap),
      .txm_tready   (txm_exp_tready),
      .accept_enable(ready_q),
      .head_valid   (exp_head_valid),
      .head_len     (exp_head_len),
      .head_tsreq   (exp_head_tsreq),
      .head_tag     (exp_head_tag),
      .frame_start  (exp_frame_start),
      .frame_over   (frame_over),
      .limit_len    (exp_limit_len),
      .word_pull    (exp_word_pull),
      .frame_abort  (exp_frame_abort),
      .frame_drop   (1'b0),
      .link_down    (link_down),
      .word_valid   (exp_word_valid),
      .word_data    (exp_word_data),
      .word_last    (exp_word_last),
      .word_limit   (exp_word_limit),
      .word_count   (exp_word_count),
      .word_gap     (exp_word_gap),
      .word_bad     (exp_word_bad),
      .rem_le16     (exp_rem_le16),
      .rem_cut      (),
      .frame_waiting(exp_frame_waiting),
      .first_offer  (exp_first_offer),
      .drop_event   (exp_drop_event)
  );

  jmm_txm_client u_pre (
      .clk          (clk),
      .rst_n        (rst_n),
      .tas_tdata    (tas_pre_tdata),
      .tas_tkeep    (tas_pre_tkeep),
      .tas_tvalid   (tas_pre_tvalid),
      .tas_tlast    (tas_pre_tlast),
      .tas_tuser    (tas_pre_tuser),
      .tas_gap      (tas_pre_gap),
      .txm_tready   (txm_pre_tready),
      .accept_enable(ready_q),
      .head_valid   (pre_head_valid),
      .head_len     (pre_head_len),
      .head_tsreq   (),
      .head_tag     (),
      .frame_start  (pre_frame_start),
      .frame_over   (frame_over),
      .limit_len    (pre_limit_len),
      .word_pull    (pre_word_pull),
      .frame_abort  (pre_frame_abort),
      .frame_drop   (pre_frame_drop),
      .link_down    (link_down),
      .word_valid   (pre_word_valid),
      .word_data    (pre_word_data),
      .word_last    (pre_word_last),
      .word_limit   (pre_word_limit),
      .word_count   (pre_word_count),
      .word_gap     (pre_word_gap),
      .word_bad     (pre_word_bad),
      .rem_le16     (pre_rem_le16),
      .rem_cut      (pre_rem_cut),
      .frame_waiting(pre_frame_waiting),
      .first_offer  (pre_first_offer),
      .drop_event   (pre_drop_event)
  );
  // verilator lint_on PINCONNECTEMPTY

  // DECISION
  wire        crc_first_s1;
  wire        crc_last_s1;
  wire [ 2:0] crc_lane_s1;
  wire        slot_head_s1;
  wire        slot_word_s1;
  wire        slot_end_s1;
  wire        slot_error_s1;
  wire [ 3:0] slot_count_s1;
  wire [63:0] slot_data_s1;
  wire [15:0] slot_header_s1;
  wire        slot_mcrc_s1;
  wire        slot_shift_s1;
  wire        slot_direct_s1;
  wire [ 1:0] slot_fcs_s1;
  wire        slot_tsreq_s1;
  wire [15:0] slot_tag_s1;
  wire [ 2:0] slot_event_s1;
  wire        exp_frame_event;
  wire        pre_frame_event;
  wire        exp_error_event;
  wire        pre_error_event;
  wire        exp_underrun_event;
  wire        pre_underrun_event;
  wire        frag_event;
  wire        hold_event;

  jmm_txm_decide u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .exp_head_valid   (exp_head_valid),
      .exp_head_len     (exp_head_len),
      .exp_head_tsreq   (exp_head_tsreq),
      .exp_head_tag     (exp_head_tag),
      .exp_word_valid   (exp_word_valid),
      .exp_word_data    (exp_word_data),
      .exp_word_last    (exp_word_last),
      .exp_word_limit   (exp_word_limit),
      .exp_word_count   (exp_word_count),
      .exp_word_gap     (exp_word_gap),
      .exp_word_bad     (exp_word_bad),
      .exp_rem_le16     (exp_rem_le16),
      .exp_frame_waiting(exp_frame_waiting),
      .exp_first_offer  (exp_first_offer),
      .exp_frame_start  (exp_frame_start),
      .frame_over       (frame_over),
      .exp_limit_len    (exp_limit_len),
      .exp_word_pull    (exp_word_pull),
      .exp_frame_abort  (exp_frame_abort),
      .pre_head_valid   (pre_head_valid),
      .pre_head_len     (pre_head_len),
      .pre_word_valid   (pre_word_valid),
      .pre_word_data    (pre_word_data),
      .pre_word_last    (pre_word_last),
      .pre_word_limit   (pre_word_limit),
      .pre_word_count   (pre_word_count),
      .pre_word_gap     (pre_word_gap),
      .pre_word_bad     (pre_word_bad),
      .pre_rem_le16     (pre_rem_le16),
      .pre_rem_cut      (pre_rem_cut),
      .pre_frame_waiting(pre_frame_waiting),
      .pre_first_offer  (pre_first_offer),
      .pre_frame_start  (pre_frame_start),
      .pre_limit_len    (pre_limit_len),
      .pre_word_pull    (pre_word_pull),
      .pre_frame_abort  (pre_frame_abort),
      .pre_frame_drop   (pre_frame_drop),
      .tas_exp_pending  (tas_exp_pending),
      .tas_hold         (tas_hold),
      .csr_add_frag_size(csr_add_frag_size),
      .csr_max_frame_len(csr_max_frame_len),
      .vfy_pre_active   (vfy_pre_active),
      .vfy_send_verify  (vfy_send_verify),
      .vfy_send_respond (vfy_send_respond),
      .rxm_local_fault  (rxm_local_fault),
      .rxm_remote_fault (rxm_remote_fault),
      .link_down        (link_down),
      .txm_exp_start_ok (txm_exp_start_ok),
      .txm_pre_start_ok (txm_pre_start_ok),
      .txm_verify_sent  (txm_verify_sent),
      .txm_respond_sent (txm_respond_sent),
      .hold_event       (hold_event),
      .txm_crc_exp_valid(txm_crc_exp_valid),
      .txm_crc_pre_valid(txm_crc_pre_valid),
      .crc_first_s1     (crc_first_s1),
      .crc_last_s1      (crc_last_s1),
      .crc_lane_s1      (crc_lane_s1),
      .slot_head_s1     (slot_head_s1),
      .slot_word_s1     (slot_word_s1),
      .slot_end_s1      (slot_end_s1),
      .slot_error_s1    (slot_error_s1),
      .slot_count_s1    (slot_count_s1),
      .slot_data_s1     (slot_data_s1),
      .slot_header_s1   (slot_header_s1),
      .slot_mcrc_s1     (slot_mcrc_s1),
      .slot_shift_s1    (slot_shift_s1),
      .slot_direct_s1   (slot_direct_s1),
      .slot_fcs_s1      (slot_fcs_s1),
      .slot_tsreq_s1    (slot_tsreq_s1),
      .slot_tag_s1      (slot_tag_s1),
      .slot_event_s1    (slot_event_s1)
  );

  // CRC ENGINE INPUTS
  assign txm_crc_exp_first = crc_first_s1;
  assign txm_crc_exp_last  = crc_last_s1;
  assign txm_crc_exp_lane  = crc_lane_s1;
  assign txm_crc_exp_data  = slot_data_s1;
  assign txm_crc_pre_first = crc_first_s1;
  assign txm_crc_pre_last  = crc_last_s1;
  assign txm_crc_pre_lane  = crc_lane_s1;
  assign txm_crc_pre_data  = slot_data_s1;

  // FRAMER
  jmm_txm_framer u_framer (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_head_s1      (slot_head_s1),
      .slot_word_s1      (slot_word_s1),
      .slot_end_s1       (slot_end_s1),
      .slot_error_s1     (slot_error_s1),
      .slot_count_s1     (slot_count_s1),
      .slot_data_s1      (slot_data_s1),
      .slot_header_s1    (slot_header_s1),
      .slot_mcrc_s1      (slot_mcrc_s1),
      .slot_shift_s1     (slot_shift_s1),
      .slot_direct_s1    (slot_direct_s1),
      .slot_fcs_s1       (slot_fcs_s1),
      .slot_tsreq_s1     (slot_tsreq_s1),
      .slot_tag_s1       (slot_tag_s1),
      .slot_event_s1     (slot_event_s1),
      .crc_exp_done      (crc_exp_done),
      .crc_exp_fcs       (crc_exp_fcs),
      .crc_pre_done      (crc_pre_done),
      .crc_pre_fcs       (crc_pre_fcs),
      .crc_pre_mcrc      (crc_pre_mcrc),
      .rxm_local_fault   (rxm_local_fault),
      .xgmii_txd         (xgmii_txd),
      .xgmii_txc         (xgmii_txc),
      .txm_ts_valid      (txm_ts_valid),
      .txm_ts_lane       (txm_ts_lane),
      .txm_ts_tag        (txm_ts_tag),
      .txm_verify_sent   (txm_verify_sent),
      .txm_respond_sent  (txm_respond_sent),
      .exp_frame_event   (exp_frame_event),
      .pre_frame_event   (pre_frame_event),
      .exp_error_event   (exp_error_event),
      .pre_error_event   (pre_error_event),
      .exp_underrun_event(exp_underrun_event),
      .pre_underrun_event(pre_underrun_event),
      .frag_event        (frag_event)
  );

  // EVENTS
  assign txm_events[JMM_TXEV_EXP_FRAME]    = exp_frame_event;
  assign txm_events[JMM_TXEV_PRE_FRAME]    = pre_frame_event;
  assign txm_events[JMM_TXEV_EXP_ERROR]    = exp_error_event;
  assign txm_events[JMM_TXEV_PRE_ERROR]    = pre_error_event;
  assign txm_events[JMM_TXEV_EXP_UNDERRUN] = exp_underrun_event;
  assign txm_events[JMM_TXEV_PRE_UNDERRUN] = pre_underrun_event;
  assign txm_events[JMM_TXEV_EXP_DROP]     = exp_drop_event;
  assign txm_events[JMM_TXEV_PRE_DROP]     = pre_drop_event;
  assign txm_events[JMM_TXEV_FRAG]         = frag_event;
  assign txm_events[JMM_TXEV_HOLD]         = hold_event;

endmodule
