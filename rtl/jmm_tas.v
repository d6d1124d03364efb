// Time-aware gate and strict-priority routing of the egress classes to the two MAC clients
module jmm_tas #(
    parameter integer HAS_GATE = 1
) (
    input wire clk,
    input wire rst_n,

    // EGRESS CLASS STREAMS
    input  wire [511:0] eg_tdata,
    input  wire [ 63:0] eg_tkeep,
    input  wire [  7:0] eg_tvalid,
    output wire [  7:0] eg_tready,
    input  wire [  7:0] eg_tlast,
    input  wire [255:0] eg_tuser,

    input wire [7:0] csr_class_express,

    // TIME
    input wire [47:0] tsu_time_sec,
    input wire [29:0] tsu_time_ns,
    input wire        tsu_time_step,

    // GATE CONTROL
    input  wire        csr_gate_enable,
    input  wire        csr_gate_change_req,
    input  wire [ 7:0] csr_gate_admin_states,
    input  wire [ 8:0] csr_gate_admin_len,
    input  wire [29:0] csr_gate_admin_cycle,
    input  wire [47:0] csr_gate_admin_base_sec,
    input  wire [29:0] csr_gate_admin_base_ns,
    input  wire [ 7:0] csr_gate_hold_advance,
    output wire        tas_gate_pending,
    output wire        tas_gate_running,
    output wire        tas_gate_restart,
    output wire [ 7:0] tas_gate_states,
    output wire [ 7:0] tas_gate_index,
    output wire        tas_gate_oper_bank,
    output wire        tas_gate_swap,
    output wire        tas_gate_change_error,
    output wire        tas_gate_change_valid,
    output wire [47:0] tas_gate_change_sec,
    output wire [29:0] tas_gate_change_ns,
    output wire        tas_gcl_rd_en,
    output wire        tas_gcl_rd_bank,
    output wire [ 7:0] tas_gcl_rd_addr,
    input  wire [41:0] csr_gcl_rd_data,
    input  wire        csr_gcl_claim,

    // EXPRESS CLIENT
    output wire [63:0] tas_exp_tdata,
    output wire [ 7:0] tas_exp_tkeep,
    output wire        tas_exp_tvalid,
    output wire        tas_exp_tlast,
    output wire [31:0] tas_exp_tuser,
    output wire        tas_exp_gap,
    input  wire        txm_exp_tready,
    input  wire        txm_exp_start_ok,
    output wire        tas_exp_pending,

    // PREEMPTABLE CLIENT
    output wire [63:0] tas_pre_tdata,
    output wire [ 7:0] tas_pre_tkeep,
    output wire        tas_pre_tvalid,
    output wire        tas_pre_tlast,
    output wire [31:0] tas_pre_tuser,
    output wire        tas_pre_gap,
    input  wire        txm_pre_tready,
    input  wire        txm_pre_start_ok,

    output wire tas_hold
);

  // Shared definitions, of which each unit uses a few
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DIST_W = 14;

  wire exp_sel_valid;
  wire [JMM_CLASS_W-1:0] exp_sel_class;
  wire [7:0] exp_reserved;
  wire [7:0] exp_eg_tready;
  wire exp_first_waiting;
  wire pre_sel_valid;
  wire [JMM_CLASS_W-1:0] pre_sel_class;
  wire [7:0] pre_reserved;
  wire [7:0] pre_eg_tready;
  // verilator lint_off UNUSEDSIGNAL
  // Only an express first beat counts as waiting for the merge.
  wire pre_first_waiting;
  // verilator lint_on UNUSEDSIGNAL

  // CLASS HEADS
  // The egress inputs go straight into these registers. A beat taken in this cycle is not a head
  // in the next one, because its class shows the following beat at the earliest then.
  wire [7:0] eg_take = eg_tvalid & eg_tready;
  reg [7:0] mid_q;  // class has a frame in progress
  reg [7:0] head_q;  // first beat waiting at the class port in the previous cycle
  reg [21:0] head_need_q[0:7];  // 41 L + 4952, the fit test scaled by 128
  reg [7:0] head_short_q;  // padded to 60 octets
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q  <= 8'd0;
      head_q <= 8'd0;
    end else begin
      mid_q  <= (eg_take & ~eg_tlast) | (mid_q & ~(eg_take & eg_tlast));
      head_q <= eg_tvalid & ~mid_q & ~eg_take;
    end
  end

  wire [JMM_LEN_W-1:0] eg_length[0:7];
  genvar h;
  generate
    for (h = 0; h < JMM_NUM_CLASSES; h = h + 1) begin : g_length
      assign eg_length[h] = eg_tuser[h*JMM_EG_TUSER_W+JMM_EG_LEN_LSB+:JMM_LEN_W];
    end
  endgenerate

  always @(posedge clk) begin
    for (k = 0; k < JMM_NUM_CLASSES; k = k + 1) begin
      head_need_q[k]  <= {3'b000, eg_length[k], 5'd0} + {5'd0, eg_length[k], 3'd0} +
          {8'd0, eg_length[k]} + 22'd4952;
      head_short_q[k] <= eg_length[k] < 14'd60;
    end
  end

  // GATE AND FIT
  wire [7:0] gate_open;  // gate states of the previous cycle, aligned with the heads
  wire [7:0] frame_fits;

  generate
    if (HAS_GATE != 0) begin : g_gate
      wire [7:0] fit_none;
      wire [7:0] fit_min;
      wire [DIST_W*8-1:0] fit_dist;
      wire guard_on;
      wire [DIST_W-1:0] guard_dist;
      wire guard_min;
      wire gate_hold;
      reg [7:0] gate_open_q;

      jmm_tas_gate u_gate (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .tsu_time_sec           (tsu_time_sec),
          .tsu_time_ns            (tsu_time_ns),
          .tsu_time_step          (tsu_time_step),
          .csr_gate_enable        (csr_gate_enable),
          .csr_gate_change_req    (csr_gate_change_req),
          .csr_gate_admin_states  (csr_gate_admin_states),
          .csr_gate_admin_len     (csr_gate_admin_len),
          .csr_gate_admin_cycle   (csr_gate_admin_cycle),
          .csr_gate_admin_base_sec(csr_gate_admin_base_sec),
          .csr_gate_admin_base_ns (csr_gate_admin_base_ns),
          .csr_gate_hold_advance  (csr_gate_hold_advance),
          .tas_gate_pending       (tas_gate_pending),
          .tas_gate_running       (tas_gate_running),
          .tas_gate_restart       (tas_gate_restart),
          .tas_gate_states        (tas_gate_states),
          .tas_gate_index         (tas_gate_index),
          .tas_gate_oper_bank     (tas_gate_oper_bank),
          .tas_gate_swap          (tas_gate_swap),
          .tas_gate_change_error  (tas_gate_change_error),
          .tas_gate_change_valid  (tas_gate_change_valid),
          .tas_gate_change_sec    (tas_gate_change_sec),
          .tas_gate_change_ns     (tas_gate_change_ns),
          .tas_gcl_rd_en          (tas_gcl_rd_en),
          .tas_gcl_rd_bank        (tas_gcl_rd_bank),
          .tas_gcl_rd_addr        (tas_gcl_rd_addr),
          .csr_gcl_rd_data        (csr_gcl_rd_data),
          .csr_gcl_claim          (csr_gcl_claim),
          .gate_hold              (gate_hold),
          .fit_none               (fit_none),
          .fit_dist               (fit_dist),
          .fit_min                (fit_min),
          .guard_on               (guard_on),
          .guard_dist             (guard_dist),
          .guard_min              (guard_min)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gate_open_q <= 8'hFF;
        end else begin
          gate_open_q <= tas_gate_states;
        end
      end

      // FIT COMPARE
      // With D the distance in ns, W(L) + 31 <= D is 41*L + 4952 <= 128*D for L of 60 and more.
      // A disabled gate, or one with no list running or pending, never closes, so every frame fits.
      reg fit_free_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fit_free_q <= 1'b1;
        end else begin
          fit_free_q <= !csr_gate_enable || (!tas_gate_running && !tas_gate_pending);
        end
      end

      genvar c;
      for (c = 0; c < JMM_NUM_CLASSES; c = c + 1) begin : g_fit
        wire [DIST_W-1:0] distance = fit_dist[c*DIST_W+:DIST_W];
        wire fits_need = head_need_q[c] <= {1'b0, distance, 7'd0};
        wire fits_guard = head_need_q[c] <= {1'b0, guard_dist, 7'd0};
        wire no_close = fit_free_q || fit_none[c];
        wire guard_ok = !guard_on || (head_short_q[c] ? guard_min : fits_guard);
        assign frame_fits[c] = (no_close || (head_short_q[c] ? fit_min[c] : fits_need)) && guard_ok;
      end

      assign gate_open = gate_open_q;
      assign tas_hold  = gate_hold;
    end else begin : g_no_gate
      // Without the gate the time, the gate registers and the frame lengths have no load.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_gate_inputs = ^{
        tsu_time_sec,
        tsu_time_ns,
        tsu_time_step,
        csr_gate_enable,
        csr_gate_change_req,
        csr_gate_admin_states,
        csr_gate_admin_len,
        csr_gate_admin_cycle,
        csr_gate_admin_base_sec,
        csr_gate_admin_base_ns,
        csr_gate_hold_advance,
        csr_gcl_rd_data,
        csr_gcl_claim,
        head_need_q[0],
        head_need_q[1],
        head_need_q[2],
        head_need_q[3],
        head_need_q[4],
        head_need_q[5],
        head_need_q[6],
        head_need_q[7],
        head_short_q
      };
      // verilator lint_on UNUSEDSIGNAL
      assign gate_open             = 8'hFF;
      assign frame_fits            = 8'hFF;
      assign tas_hold              = 1'b0;
      assign tas_gate_pending      = 1'b0;
      assign tas_gate_running      = 1'b0;
      assign tas_gate_restart      = 1'b0;
      assign tas_gate_states       = 8'hFF;
      assign tas_gate_index        = 8'd0;
      assign tas_gate_oper_bank    = 1'b0;
      assign tas_gate_swap         = 1'b0;
      assign tas_gate_change_error = 1'b0;
      assign tas_gate_change_valid = 1'b0;
      assign tas_gate_change_sec   = 48'd0;
      assign tas_gate_change_ns    = 30'd0;
      assign tas_gcl_rd_en         = 1'b0;
      assign tas_gcl_rd_bank       = 1'b0;
      assign tas_gcl_rd_addr       = 8'd0;
    end
  endgenerate

  // ELIGIBILITY
  // A class held by one client is kept away from the other even when its mapping changes. A
  // client may take the first beat of its reserved class in this cycle and latch it only in the
  // next, so the reservation is kept away as well.
  wire [7:0] exp_latched = exp_sel_valid ? (8'd1 << exp_sel_class) : 8'd0;
  wire [7:0] pre_latched = pre_sel_valid ? (8'd1 << pre_sel_class) : 8'd0;
  wire [7:0] exp_allowed = csr_class_express & ~pre_latched & ~pre_reserved;
  wire [7:0] pre_allowed = ~csr_class_express & ~exp_latched & ~exp_reserved;
  wire [7:0] ready_heads = head_q & gate_open & frame_fits;
  wire [7:0] exp_eligible = ready_heads & exp_allowed;
  wire [7:0] pre_eligible = ready_heads & pre_allowed;

  // EXPRESS SELECTOR
  jmm_tas_client u_exp (
      .clk              (clk),
      .rst_n            (rst_n),
      .sel_eligible     (exp_eligible),
      .sel_valid        (exp_sel_valid),
      .sel_class        (exp_sel_class),
      .sel_reserved     (exp_reserved),
      .sel_tready       (exp_eg_tready),
      .sel_first_waiting(exp_first_waiting),
      .eg_tdata         (eg_tdata),
      .eg_tkeep         (eg_tkeep),
      .eg_tvalid        (eg_tvalid),
      .eg_tlast         (eg_tlast),
      .eg_tuser         (eg_tuser),
      .out_tdata        (tas_exp_tdata),
      .out_tkeep        (tas_exp_tkeep),
      .out_tvalid       (tas_exp_tvalid),
      .out_tlast        (tas_exp_tlast),
      .out_tuser        (tas_exp_tuser),
      .out_gap          (tas_exp_gap),
      .out_tready       (txm_exp_tready),
      .out_start_ok     (txm_exp_start_ok)
  );

  // PREEMPTABLE SELECTOR
  jmm_tas_client u_pre (
      .clk              (clk),
      .rst_n            (rst_n),
      .sel_eligible     (pre_eligible),
      .sel_valid        (pre_sel_valid),
      .sel_class        (pre_sel_class),
      .sel_reserved     (pre_reserved),
      .sel_tready       (pre_eg_tready),
      .sel_first_waiting(pre_first_waiting),
      .eg_tdata         (eg_tdata),
      .eg_tkeep         (eg_tkeep),
      .eg_tvalid        (eg_tvalid),
      .eg_tlast         (eg_tlast),
      .eg_tuser         (eg_tuser),
      .out_tdata        (tas_pre_tdata),
      .out_tkeep        (tas_pre_tkeep),
      .out_tvalid       (tas_pre_tvalid),
      .out_tlast        (tas_pre_tlast),
      .out_tuser        (tas_pre_tuser),
      .out_gap          (tas_pre_gap),
      .out_tready       (txm_pre_tready),
      .out_start_ok     (txm_pre_start_ok)
  );

  // OUTPUTS
  assign eg_tready       = exp_eg_tready | pre_eg_tready;
  // A frame waits from the cycle in which its first beat is taken, even where eligibility, judged
  // afresh in that cycle, has already ended.
  assign tas_exp_pending = (|exp_eligible) || exp_first_waiting;

endmodule
