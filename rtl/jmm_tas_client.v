// Strict-priority class selector and output queue of one MAC client
module jmm_tas_client (
    input wire clk,
    input wire rst_n,

    // CLASS STATE
    input wire [7:0] sel_eligible,  // head seen, gate open and frame fits, registered terms only
    output wire sel_valid,  // a frame is in progress
    output wire [2:0] sel_class,
    output wire [7:0] sel_reserved,  // class whose first beat may be taken in this cycle
    output wire [7:0] sel_tready,
    output wire sel_first_waiting,  // first beat taken in this cycle or queued, not yet passed on

    // EGRESS CLASS STREAMS
    input wire [511:0] eg_tdata,
    input wire [ 63:0] eg_tkeep,
    input wire [  7:0] eg_tvalid,
    input wire [  7:0] eg_tlast,
    input wire [255:0] eg_tuser,

    // CLIENT STREAM
    output wire [63:0] out_tdata,
    output wire [ 7:0] out_tkeep,
    output wire        out_tvalid,
    output wire        out_tlast,
    output wire [31:0] out_tuser,
    output wire        out_gap,  // underrun gap at the class port before this beat
    input  wire        out_tready,
    input  wire        out_start_ok
);

  // Shared definitions, of which each unit uses a few
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer BEAT_W = JMM_DATA_W + JMM_KEEP_W + 1 + JMM_EG_TUSER_W + 1;
  localparam integer DEPTH = 4;

  reg cur_valid_q;  // first beat taken, tlast not yet
  reg [JMM_CLASS_W-1:0] cur_class_q;
  reg res_valid_q;  // class whose first beat is taken next
  reg [JMM_CLASS_W-1:0] res_class_q;
  reg cont_q;  // ready for the next beat of the current frame
  reg took_first_q;
  reg port_gap_q;  // gap at the class port since the last beat taken

  reg [BEAT_W-1:0] queue_q[0:DEPTH-1];
  reg [DEPTH-1:0] queue_valid_q;
  reg [1:0] write_q;
  reg [1:0] read_q;
  reg [2:0] count_q;
  reg out_mid_q;

  // PRIORITY
  reg best_valid;
  reg [JMM_CLASS_W-1:0] best_class;
  integer k;

  always @(*) begin
    best_valid = 1'b0;
    best_class = {JMM_CLASS_W{1'b0}};
    for (k = 0; k < JMM_NUM_CLASSES; k = k + 1) begin
      if (sel_eligible[k]) begin
        best_valid = 1'b1;
        best_class = k[JMM_CLASS_W-1:0];
      end
    end
  end

  // PORT HANDSHAKE
  // The reserved first beat is still at its port, because a beat seen and not taken stays there.
  // Taking it is the commit, so it waits for start permission and for the queue to drain to
  // that beat by the next cycle.
  wire pop = queue_valid_q[read_q] && out_tready;
  wire first_room = count_q == 3'd0 || (count_q == 3'd1 && pop);
  wire take_first = res_valid_q && !cur_valid_q && !took_first_q && out_start_ok && first_room;

  wire [JMM_CLASS_W-1:0] port_class = (cur_valid_q || !res_valid_q) ? cur_class_q : res_class_q;
  wire [7:0] port_onehot = 8'd1 << port_class;
  wire [7:0] res_onehot = 8'd1 << res_class_q;
  wire [7:0] tready = cur_valid_q ? (cont_q ? port_onehot : 8'd0) :
      (take_first ? port_onehot : 8'd0);
  wire take = |(eg_tvalid & tready);
  wire take_last = |(eg_tvalid & tready & eg_tlast);

  // FRAME STATE
  // Room is judged as if a beat were taken in every ready cycle, so the queue never overflows.
  wire taking = (cur_valid_q && cont_q) || take_first;
  wire [2:0] count_bound = count_q + {2'b00, taking} - {2'b00, pop};
  wire frame_next = (cur_valid_q || take_first) && !take_last;

  // A gap is a ready cycle without a beat inside the frame. The queue may hide it from the merge,
  // so it is marked on the next beat taken.
  wire port_gap = cur_valid_q && cont_q && !take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      cur_class_q  <= {JMM_CLASS_W{1'b0}};
      res_valid_q  <= 1'b0;
      res_class_q  <= {JMM_CLASS_W{1'b0}};
      cont_q       <= 1'b0;
      took_first_q <= 1'b0;
      port_gap_q   <= 1'b0;
    end else begin
      cur_valid_q  <= frame_next;
      took_first_q <= take_first;
      port_gap_q   <= port_gap || (port_gap_q && !take);
      if (take_first) cur_class_q <= res_class_q;
      cont_q      <= frame_next && count_bound <= 3'd3;
      res_valid_q <= best_valid;
      res_class_q <= best_class;
    end
  end

  // OUTPUT QUEUE
  wire [BEAT_W-1:0] port_beat = {
    port_gap_q,
    eg_tuser[port_class*JMM_EG_TUSER_W+:JMM_EG_TUSER_W],
    eg_tlast[port_class],
    eg_tkeep[port_class*JMM_KEEP_W+:JMM_KEEP_W],
    eg_tdata[port_class*JMM_DATA_W+:JMM_DATA_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= {DEPTH{1'b0}};
      write_q       <= 2'd0;
      read_q        <= 2'd0;
      count_q       <= 3'd0;
      out_mid_q     <= 1'b0;
    end else begin
      if (take) write_q <= write_q + 2'd1;
      if (pop) read_q <= read_q + 2'd1;
      count_q <= count_q + {2'b00, take} - {2'b00, pop};
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (take && write_q == k[1:0]) queue_valid_q[k] <= 1'b1;
        else if (pop && read_q == k[1:0]) queue_valid_q[k] <= 1'b0;
      end
      if (pop) out_mid_q <= !out_tlast;
    end
  end

  // The entry under the write pointer loads every cycle, and only a taken beat is marked valid.
  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (write_q == k[1:0] && !queue_valid_q[k]) queue_q[k] <= port_beat;
    end
  end

  // OUTPUTS
  wire [BEAT_W-1:0] out_beat = queue_q[read_q];

  assign sel_valid         = cur_valid_q;
  assign sel_class         = cur_class_q;
  assign sel_reserved      = (res_valid_q && !cur_valid_q && !took_first_q) ? res_onehot : 8'd0;
  assign sel_tready        = tready;
  assign sel_first_waiting = take_first || (queue_valid_q[read_q] && !out_mid_q);

  assign out_tdata         = out_beat[JMM_DATA_W-1:0];
  assign out_tkeep         = out_beat[JMM_DATA_W+:JMM_KEEP_W];
  assign out_tlast         = out_beat[JMM_DATA_W+JMM_KEEP_W];
  assign out_tuser         = out_beat[BEAT_W-2-:JMM_EG_TUSER_W];
  assign out_gap           = out_beat[BEAT_W-1];
  assign out_tvalid        = queue_valid_q[read_q];

endmodule
