// Jelgava-MMS frame-preemption engine for one 25GbE port
module jmm_top #(
    parameter integer HAS_GATE = 1,
    parameter integer HAS_TSU  = 1
) (
    input  wire         clk,
    input  wire         rst_n,

    // EGRESS CLASS STREAMS, class k on slice k
    input  wire [511:0] eg_tdata,
    input  wire [63:0]  eg_tkeep,
    input  wire [7:0]   eg_tvalid,
    output wire [7:0]   eg_tready,
    input  wire [7:0]   eg_tlast,
    input  wire [255:0] eg_tuser,

    // EXPRESS RECEIVE STREAM
    output wire [63:0]  rxe_tdata,
    output wire [7:0]   rxe_tkeep,
    output wire         rxe_tvalid,
    output wire         rxe_tlast,
    output wire [95:0]  rxe_tuser,

    // PREEMPTABLE RECEIVE STREAM
    output wire [63:0]  rxp_tdata,
    output wire [7:0]   rxp_tkeep,
    output wire         rxp_tvalid,
    output wire         rxp_tlast,
    output wire [95:0]  rxp_tuser,

    // XGMII
    output wire [63:0]  xgmii_txd,
    output wire [7:0]   xgmii_txc,
    input  wire [63:0]  xgmii_rxd,
    input  wire [7:0]   xgmii_rxc,

    // APB4
    input  wire [11:0]  paddr,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [31:0]  pwdata,
    input  wire [3:0]   pstrb,
    input  wire [2:0]   pprot,
    output wire [31:0]  prdata,
    output wire         pready,
    output wire         pslverr,

    output wire         irq
);

  // The shared include holds constants for every unit.
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // CONFIGURATION
  wire                     csr_pe_enable;
  wire                     csr_verify_dis;
  wire [1:0]               csr_add_frag_size;
  wire [7:0]               csr_verify_time;
  wire [3:0]               csr_verify_limit;
  wire [19:0]              csr_ms_prescale;
  wire [13:0]              csr_max_frame_len;
  wire [7:0]               csr_class_express;

  // SELECTED CLIENT STREAMS
  wire [63:0]              tas_exp_tdata;
  wire [7:0]               tas_exp_tkeep;
  wire                     tas_exp_tvalid;
  wire                     tas_exp_tlast;
  wire [31:0]              tas_exp_tuser;
  wire                     tas_exp_gap;
  wire                     tas_exp_pending;
  wire [63:0]              tas_pre_tdata;
  wire [7:0]               tas_pre_tkeep;
  wire                     tas_pre_tvalid;
  wire                     tas_pre_tlast;
  wire [31:0]              tas_pre_tuser;
  wire                     tas_pre_gap;
  wire                     tas_hold;
  wire                     txm_exp_tready;
  wire                     txm_exp_start_ok;
  wire                     txm_pre_tready;
  wire                     txm_pre_start_ok;

  // TRANSMIT CRC
  wire                     txm_crc_exp_valid;
  wire                     txm_crc_exp_first;
  wire                     txm_crc_exp_last;
  wire [2:0]               txm_crc_exp_lane;
  wire [63:0]              txm_crc_exp_data;
  wire                     txm_crc_pre_valid;
  wire                     txm_crc_pre_first;
  wire                     txm_crc_pre_last;
  wire [2:0]               txm_crc_pre_lane;
  wire [63:0]              txm_crc_pre_data;
  wire                     crc_tx_exp_done;
  wire [31:0]              crc_tx_exp_fcs;
  wire                     crc_tx_pre_done;
  wire [31:0]              crc_tx_pre_fcs;
  wire [31:0]              crc_tx_pre_mcrc;

  // RECEIVE CRC
  wire                     rxm_crc_exp_valid;
  wire                     rxm_crc_exp_first;
  wire                     rxm_crc_exp_last;
  wire [2:0]               rxm_crc_exp_lane;
  wire [63:0]              rxm_crc_exp_data;
  wire                     rxm_crc_pre_valid;
  wire                     rxm_crc_pre_first;
  wire                     rxm_crc_pre_last;
  wire [2:0]               rxm_crc_pre_lane;
  wire [63:0]              rxm_crc_pre_data;
  wire                     crc_rx_exp_done;
  wire [31:0]              crc_rx_exp_fcs;
  wire                     crc_rx_pre_done;
  wire [31:0]              crc_rx_pre_fcs;
  wire [31:0]              crc_rx_pre_mcrc;

  // MERGE CONTROL AND STATUS
  wire                     vfy_pre_active;
  wire                     vfy_send_verify;
  wire                     vfy_send_respond;
  wire [2:0]               vfy_status;
  wire                     txm_verify_sent;
  wire                     txm_respond_sent;
  wire                     rxm_local_fault;
  wire                     rxm_remote_fault;
  wire [JMM_TXEV_W-1:0]    txm_events;
  wire [JMM_RXEV_W-1:0]    rxm_events;
  wire [2:0]               rxm_smd_errors;

  // TIMESTAMP EVENTS
  wire                     txm_ts_valid;
  wire [2:0]               txm_ts_lane;
  wire [15:0]              txm_ts_tag;
  wire                     rxm_ts_valid;
  wire [2:0]               rxm_ts_lane;
  wire                     tsu_rx_ts_valid;
  wire [93:0]              tsu_rx_ts;

  // TIME
  wire [7:0]               csr_incr_ns;
  wire [31:0]              csr_incr_frac;
  wire                     csr_time_set;
  wire [47:0]              csr_time_set_sec;
  wire [29:0]              csr_time_set_ns;
  wire [31:0]              csr_time_set_frac;
  wire                     csr_time_snap;
  wire                     csr_time_offset;
  wire [31:0]              csr_time_offset_ns;
  wire                     csr_txts_pop;
  wire [47:0]              tsu_time_sec;
  wire [29:0]              tsu_time_ns;
  wire                     tsu_time_step;
  wire [47:0]              tsu_snap_sec;
  wire [29:0]              tsu_snap_ns;
  wire [31:0]              tsu_snap_frac;
  wire [4:0]               tsu_txts_level;
  wire [15:0]              tsu_txts_tag;
  wire [47:0]              tsu_txts_sec;
  wire [29:0]              tsu_txts_ns;
  wire [15:0]              tsu_txts_frac;
  wire                     tsu_txts_push;
  wire                     tsu_txts_overflow;

  // GATE CONTROL
  wire                     csr_gate_enable;
  wire                     csr_gate_change_req;
  wire [7:0]               csr_gate_admin_states;
  wire [8:0]               csr_gate_admin_len;
  wire [29:0]              csr_gate_admin_cycle;
  wire [47:0]              csr_gate_admin_base_sec;
  wire [29:0]              csr_gate_admin_base_ns;
  wire [7:0]               csr_gate_hold_advance;
  wire                     tas_gate_pending;
  wire                     tas_gate_running;
  wire                     tas_gate_restart;
  wire [7:0]               tas_gate_states;
  wire [7:0]               tas_gate_index;
  wire                     tas_gate_oper_bank;
  wire                     tas_gate_swap;
  wire                     tas_gate_change_error;
  wire                     tas_gate_change_valid;
  wire [47:0]              tas_gate_change_sec;
  wire [29:0]              tas_gate_change_ns;
  wire                     tas_gcl_rd_en;
  wire                     tas_gcl_rd_bank;
  wire [7:0]               tas_gcl_rd_addr;
  wire [41:0]              csr_gcl_rd_data;
  wire                     csr_gcl_claim;

  // TIME-AWARE GATE AND CLASS SELECTION
  jmm_tas #(
      .HAS_GATE(HAS_GATE)
  ) u_tas (
      .clk               (clk),
      .rst_n             (rst_n),
      .eg_tdata          (eg_tdata),
      .eg_tkeep          (eg_tkeep),
      .eg_tvalid         (eg_tvalid),
      .eg_tready         (eg_tready),
      .eg_tlast          (eg_tlast),
      .eg_tuser          (eg_tuser),
      .csr_class_express (csr_class_express),
      .tsu_time_sec      (tsu_time_sec),
      .tsu_time_ns       (tsu_time_ns),
      .tsu_time_step     (tsu_time_step),
      .csr_gate_enable         (csr_gate_enable),
      .csr_gate_change_req     (csr_gate_change_req),
      .csr_gate_admin_states   (csr_gate_admin_states),
      .csr_gate_admin_len      (csr_gate_admin_len),
      .csr_gate_admin_cycle    (csr_gate_admin_cycle),
      .csr_gate_admin_base_sec (csr_gate_admin_base_sec),
      .csr_gate_admin_base_ns  (csr_gate_admin_base_ns),
      .csr_gate_hold_advance   (csr_gate_hold_advance),
      .tas_gate_pending        (tas_gate_pending),
      .tas_gate_running        (tas_gate_running),
      .tas_gate_restart        (tas_gate_restart),
      .tas_gate_states         (tas_gate_states),
      .tas_gate_index          (tas_gate_index),
      .tas_gate_oper_bank      (tas_gate_oper_bank),
      .tas_gate_swap           (tas_gate_swap),
      .tas_gate_change_error   (tas_gate_change_error),
      .tas_gate_change_valid   (tas_gate_change_valid),
      .tas_gate_change_sec     (tas_gate_change_sec),
      .tas_gate_change_ns      (tas_gate_change_ns),
      .tas_gcl_rd_en           (tas_gcl_rd_en),
      .tas_gcl_rd_bank         (tas_gcl_rd_bank),
      .tas_gcl_rd_addr         (tas_gcl_rd_addr),
      .csr_gcl_rd_data         (csr_gcl_rd_data),
      .csr_gcl_claim           (csr_gcl_claim),
      .tas_exp_tdata     (tas_exp_tdata),
      .tas_exp_tkeep     (tas_exp_tkeep),
      .tas_exp_tvalid    (tas_exp_tvalid),
      .tas_exp_tlast     (tas_exp_tlast),
      .tas_exp_tuser     (tas_exp_tuser),
      .tas_exp_gap       (tas_exp_gap),
      .txm_exp_tready    (txm_exp_tready),
      .txm_exp_start_ok  (txm_exp_start_ok),
      .tas_exp_pending   (tas_exp_pending),
      .tas_pre_tdata     (tas_pre_tdata),
      .tas_pre_tkeep     (tas_pre_tkeep),
      .tas_pre_tvalid    (tas_pre_tvalid),
      .tas_pre_tlast     (tas_pre_tlast),
      .tas_pre_tuser     (tas_pre_tuser),
      .tas_pre_gap       (tas_pre_gap),
      .txm_pre_tready    (txm_pre_tready),
      .txm_pre_start_ok  (txm_pre_start_ok),
      .tas_hold          (tas_hold)
  );

  // TRANSMIT MAC MERGE
  jmm_txm u_txm (
      .clk                (clk),
      .rst_n              (rst_n),
      .tas_exp_tdata      (tas_exp_tdata),
      .tas_exp_tkeep      (tas_exp_tkeep),
      .tas_exp_tvalid     (tas_exp_tvalid),
      .tas_exp_tlast      (tas_exp_tlast),
      .tas_exp_tuser      (tas_exp_tuser),
      .tas_exp_gap        (tas_exp_gap),
      .txm_exp_tready     (txm_exp_tready),
      .txm_exp_start_ok   (txm_exp_start_ok),
      .tas_exp_pending    (tas_exp_pending),
      .tas_pre_tdata      (tas_pre_tdata),
      .tas_pre_tkeep      (tas_pre_tkeep),
      .tas_pre_tvalid     (tas_pre_tvalid),
      .tas_pre_tlast      (tas_pre_tlast),
      .tas_pre_tuser      (tas_pre_tuser),
      .tas_pre_gap        (tas_pre_gap),
      .txm_pre_tready     (txm_pre_tready),
      .txm_pre_start_ok   (txm_pre_start_ok),
      .tas_hold           (tas_hold),
      .csr_add_frag_size  (csr_add_frag_size),
      .csr_max_frame_len  (csr_max_frame_len),
      .vfy_pre_active     (vfy_pre_active),
      .vfy_send_verify    (vfy_send_verify),
      .vfy_send_respond   (vfy_send_respond),
      .txm_verify_sent    (txm_verify_sent),
      .txm_respond_sent   (txm_respond_sent),
      .rxm_local_fault    (rxm_local_fault),
      .rxm_remote_fault   (rxm_remote_fault),
      .txm_crc_exp_valid  (txm_crc_exp_valid),
      .txm_crc_exp_first  (txm_crc_exp_first),
      .txm_crc_exp_last   (txm_crc_exp_last),
      .txm_crc_exp_lane   (txm_crc_exp_lane),
      .txm_crc_exp_data   (txm_crc_exp_data),
      .crc_exp_done       (crc_tx_exp_done),
      .crc_exp_fcs        (crc_tx_exp_fcs),
      .txm_crc_pre_valid  (txm_crc_pre_valid),
      .txm_crc_pre_first  (txm_crc_pre_first),
      .txm_crc_pre_last   (txm_crc_pre_last),
      .txm_crc_pre_lane   (txm_crc_pre_lane),
      .txm_crc_pre_data   (txm_crc_pre_data),
      .crc_pre_done       (crc_tx_pre_done),
      .crc_pre_fcs        (crc_tx_pre_fcs),
      .crc_pre_mcrc       (crc_tx_pre_mcrc),
      .xgmii_txd          (xgmii_txd),
      .xgmii_txc          (xgmii_txc),
      .txm_ts_valid       (txm_ts_valid),
      .txm_ts_lane        (txm_ts_lane),
      .txm_ts_tag         (txm_ts_tag),
      .txm_events         (txm_events)
  );

  // TRANSMIT CRC ENGINES
  jmm_crc u_crc_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .exp_valid    (txm_crc_exp_valid),
      .exp_first    (txm_crc_exp_first),
      .exp_last     (txm_crc_exp_last),
      .exp_lane     (txm_crc_exp_lane),
      .exp_data     (txm_crc_exp_data),
      .crc_exp_done (crc_tx_exp_done),
      .crc_exp_fcs  (crc_tx_exp_fcs),
      .pre_valid    (txm_crc_pre_valid),
      .pre_first    (txm_crc_pre_first),
      .pre_last     (txm_crc_pre_last),
      .pre_lane     (txm_crc_pre_lane),
      .pre_data     (txm_crc_pre_data),
      .crc_pre_done (crc_tx_pre_done),
      .crc_pre_fcs  (crc_tx_pre_fcs),
      .crc_pre_mcrc (crc_tx_pre_mcrc)
  );

  // RECEIVE MAC MERGE
  jmm_rxm u_rxm (
      .clk                (clk),
      .rst_n              (rst_n),
      .xgmii_rxd          (xgmii_rxd),
      .xgmii_rxc          (xgmii_rxc),
      .csr_max_frame_len  (csr_max_frame_len),
      .rxm_crc_exp_valid  (rxm_crc_exp_valid),
      .rxm_crc_exp_first  (rxm_crc_exp_first),
      .rxm_crc_exp_last   (rxm_crc_exp_last),
      .rxm_crc_exp_lane   (rxm_crc_exp_lane),
      .rxm_crc_exp_data   (rxm_crc_exp_data),
      .crc_exp_done       (crc_rx_exp_done),
      .crc_exp_fcs        (crc_rx_exp_fcs),
      .rxm_crc_pre_valid  (rxm_crc_pre_valid),
      .rxm_crc_pre_first  (rxm_crc_pre_first),
      .rxm_crc_pre_last   (rxm_crc_pre_last),
      .rxm_crc_pre_lane   (rxm_crc_pre_lane),
      .rxm_crc_pre_data   (rxm_crc_pre_data),
      .crc_pre_done       (crc_rx_pre_done),
      .crc_pre_fcs        (crc_rx_pre_fcs),
      .crc_pre_mcrc       (crc_rx_pre_mcrc),
      .rxe_tdata          (rxe_tdata),
      .rxe_tkeep          (rxe_tkeep),
      .rxe_tvalid         (rxe_tvalid),
      .rxe_tlast          (rxe_tlast),
      .rxe_tuser          (rxe_tuser),
      .rxp_tdata          (rxp_tdata),
      .rxp_tkeep          (rxp_tkeep),
      .rxp_tvalid         (rxp_tvalid),
      .rxp_tlast          (rxp_tlast),
      .rxp_tuser          (rxp_tuser),
      .rxm_local_fault    (rxm_local_fault),
      .rxm_remote_fault   (rxm_remote_fault),
      .rxm_ts_valid       (rxm_ts_valid),
      .rxm_ts_lane        (rxm_ts_lane),
      .tsu_rx_ts_valid    (tsu_rx_ts_valid),
      .tsu_rx_ts          (tsu_rx_ts),
      .rxm_events         (rxm_events),
      .rxm_smd_errors     (rxm_smd_errors)
  );

  // RECEIVE CRC ENGINES
  jmm_crc u_crc_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .exp_valid    (rxm_crc_exp_valid),
      .exp_first    (rxm_crc_exp_first),
      .exp_last     (rxm_crc_exp_last),
      .exp_lane     (rxm_crc_exp_lane),
      .exp_data     (rxm_crc_exp_data),
      .crc_exp_done (crc_rx_exp_done),
      .crc_exp_fcs  (crc_rx_exp_fcs),
      .pre_valid    (rxm_crc_pre_valid),
      .pre_first    (rxm_crc_pre_first),
      .pre_last     (rxm_crc_pre_last),
      .pre_lane     (rxm_crc_pre_lane),
      .pre_data     (rxm_crc_pre_data),
      .crc_pre_done (crc_rx_pre_done),
      .crc_pre_fcs  (crc_rx_pre_fcs),
      .crc_pre_mcrc (crc_rx_pre_mcrc)
  );

  // VERIFY AND RESPOND
  jmm_vfy u_vfy (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_pe_enable     (csr_pe_enable),
      .csr_verify_dis    (csr_verify_dis),
      .csr_verify_time   (csr_verify_time),
      .csr_verify_limit  (csr_verify_limit),
      .csr_ms_prescale   (csr_ms_prescale),
      .rxm_local_fault   (rxm_local_fault),
      .rxm_remote_fault  (rxm_remote_fault),
      .rxm_verify_rcvd   (rxm_events[JMM_RXEV_VERIFY]),
      .rxm_respond_rcvd  (rxm_events[JMM_RXEV_RESPOND]),
      .txm_verify_sent   (txm_verify_sent),
      .txm_respond_sent  (txm_respond_sent),
      .vfy_send_verify   (vfy_send_verify),
      .vfy_send_respond  (vfy_send_respond),
      .vfy_status        (vfy_status),
      .vfy_pre_active    (vfy_pre_active)
  );

  // TIME AND TIMESTAMPS
  // The time counter is built whenever the gate or the timestamps need it.
  generate
    if (HAS_GATE != 0 || HAS_TSU != 0) begin : g_tsu
      jmm_tsu #(
          .HAS_TIMESTAMPS(HAS_TSU)
      ) u_tsu (
          .clk               (clk),
          .rst_n             (rst_n),
          .csr_incr_ns       (csr_incr_ns),
          .csr_incr_frac     (csr_incr_frac),
          .csr_time_set      (csr_time_set),
          .csr_time_set_sec  (csr_time_set_sec),
          .csr_time_set_ns   (csr_time_set_ns),
          .csr_time_set_frac (csr_time_set_frac),
          .csr_time_snap     (csr_time_snap),
          .csr_time_offset   (csr_time_offset),
          .csr_time_offset_ns(csr_time_offset_ns),
          .csr_txts_pop      (csr_txts_pop),
          .txm_ts_valid      (txm_ts_valid),
          .txm_ts_lane       (txm_ts_lane),
          .txm_ts_tag        (txm_ts_tag),
          .rxm_ts_valid      (rxm_ts_valid),
          .rxm_ts_lane       (rxm_ts_lane),
          .tsu_time_sec      (tsu_time_sec),
          .tsu_time_ns       (tsu_time_ns),
          .tsu_time_step     (tsu_time_step),
          .tsu_snap_sec      (tsu_snap_sec),
          .tsu_snap_ns       (tsu_snap_ns),
          .tsu_snap_frac     (tsu_snap_frac),
          .tsu_txts_level    (tsu_txts_level),
          .tsu_txts_tag      (tsu_txts_tag),
          .tsu_txts_sec      (tsu_txts_sec),
          .tsu_txts_ns       (tsu_txts_ns),
          .tsu_txts_frac     (tsu_txts_frac),
          .tsu_txts_push     (tsu_txts_push),
          .tsu_txts_overflow (tsu_txts_overflow),
          .tsu_rx_ts_valid   (tsu_rx_ts_valid),
          .tsu_rx_ts         (tsu_rx_ts)
      );
    end else begin : g_no_tsu
      // Without the time unit its inputs have no reader.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_time = ^{txm_ts_valid, txm_ts_lane, txm_ts_tag, rxm_ts_valid, rxm_ts_lane,
                           csr_incr_ns, csr_incr_frac, csr_time_set, csr_time_set_sec,
                           csr_time_set_ns, csr_time_set_frac, csr_time_snap, csr_time_offset,
                           csr_time_offset_ns, csr_txts_pop};
      // verilator lint_on UNUSEDSIGNAL
      assign tsu_time_sec      = {48{1'b0}};
      assign tsu_time_ns       = {30{1'b0}};
      assign tsu_time_step     = 1'b0;
      assign tsu_snap_sec      = {48{1'b0}};
      assign tsu_snap_ns       = {30{1'b0}};
      assign tsu_snap_frac     = {32{1'b0}};
      assign tsu_txts_level    = {5{1'b0}};
      assign tsu_txts_tag      = {16{1'b0}};
      assign tsu_txts_sec      = {48{1'b0}};
      assign tsu_txts_ns       = {30{1'b0}};
      assign tsu_txts_frac     = {16{1'b0}};
      assign tsu_txts_push     = 1'b0;
      assign tsu_txts_overflow = 1'b0;
      assign tsu_rx_ts_valid   = 1'b0;
      assign tsu_rx_ts         = {94{1'b0}};
    end
  endgenerate

  // REGISTERS AND COUNTERS
  jmm_csr #(
      .HAS_GATE(HAS_GATE),
      .HAS_TSU (HAS_TSU)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .csr_pe_enable     (csr_pe_enable),
      .csr_verify_dis    (csr_verify_dis),
      .csr_add_frag_size (csr_add_frag_size),
      .csr_verify_time   (csr_verify_time),
      .csr_verify_limit  (csr_verify_limit),
      .csr_ms_prescale   (csr_ms_prescale),
      .csr_max_frame_len (csr_max_frame_len),
      .csr_class_express (csr_class_express),
      .vfy_status        (vfy_status),
      .vfy_pre_active    (vfy_pre_active),
      .rxm_local_fault   (rxm_local_fault),
      .rxm_remote_fault  (rxm_remote_fault),
      .tas_hold          (tas_hold),
      .txm_events        (txm_events),
      .rxm_events        (rxm_events),
      .rxm_smd_errors    (rxm_smd_errors),
      .csr_incr_ns       (csr_incr_ns),
      .csr_incr_frac     (csr_incr_frac),
      .csr_time_set      (csr_time_set),
      .csr_time_set_sec  (csr_time_set_sec),
      .csr_time_set_ns   (csr_time_set_ns),
      .csr_time_set_frac (csr_time_set_frac),
      .csr_time_snap     (csr_time_snap),
      .csr_time_offset   (csr_time_offset),
      .csr_time_offset_ns(csr_time_offset_ns),
      .csr_txts_pop      (csr_txts_pop),
      .tsu_snap_sec      (tsu_snap_sec),
      .tsu_snap_ns       (tsu_snap_ns),
      .tsu_snap_frac     (tsu_snap_frac),
      .tsu_txts_level    (tsu_txts_level),
      .tsu_txts_tag      (tsu_txts_tag),
      .tsu_txts_sec      (tsu_txts_sec),
      .tsu_txts_ns       (tsu_txts_ns),
      .tsu_txts_frac     (tsu_txts_frac),
      .tsu_txts_push     (tsu_txts_push),
      .tsu_txts_overflow (tsu_txts_overflow),
      .csr_gate_enable         (csr_gate_enable),
      .csr_gate_change_req     (csr_gate_change_req),
      .csr_gate_admin_states   (csr_gate_admin_states),
      .csr_gate_admin_len      (csr_gate_admin_len),
      .csr_gate_admin_cycle    (csr_gate_admin_cycle),
      .csr_gate_admin_base_sec (csr_gate_admin_base_sec),
      .csr_gate_admin_base_ns  (csr_gate_admin_base_ns),
      .csr_gate_hold_advance   (csr_gate_hold_advance),
      .tas_gate_pending        (tas_gate_pending),
      .tas_gate_running        (tas_gate_running),
      .tas_gate_restart        (tas_gate_restart),
      .tas_gate_states         (tas_gate_states),
      .tas_gate_index          (tas_gate_index),
      .tas_gate_oper_bank      (tas_gate_oper_bank),
      .tas_gate_swap           (tas_gate_swap),
      .tas_gate_change_error   (tas_gate_change_error),
      .tas_gate_change_valid   (tas_gate_change_valid),
      .tas_gate_change_sec     (tas_gate_change_sec),
      .tas_gate_change_ns      (tas_gate_change_ns),
      .tas_gcl_rd_en           (tas_gcl_rd_en),
      .tas_gcl_rd_bank         (tas_gcl_rd_bank),
      .tas_gcl_rd_addr         (tas_gcl_rd_addr),
      .csr_gcl_rd_data         (csr_gcl_rd_data),
      .csr_gcl_claim           (csr_gcl_claim)
  );

endmodule
