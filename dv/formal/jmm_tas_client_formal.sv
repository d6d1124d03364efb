// Formal harness of the class selector queue of one MAC client
module jmm_tas_client_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] sel_eligible,
    input logic [  7:0] sel_again,
    input logic [511:0] eg_tdata,
    input logic [ 63:0] eg_tkeep,
    input logic [  7:0] eg_tvalid,
    input logic [  7:0] eg_tlast,
    input logic [255:0] eg_tuser,
    input logic         out_tready,
    input logic         out_start_ok,
    input logic         watch          // picks the beat that is followed
);

  localparam integer BEAT_W = 1 + 64 + 8 + 1 + 32;

  logic        sel_valid;
  logic [ 2:0] sel_class;
  logic [ 7:0] sel_reserved;
  logic [ 7:0] sel_tready;
  logic        sel_first_waiting;
  logic [63:0] out_tdata;
  logic [ 7:0] out_tkeep;
  logic        out_tvalid;
  logic        out_tlast;
  logic [31:0] out_tuser;
  logic        out_gap;

  // Connected by name, so the harness follows the selector's port list.
  jmm_tas_client u_client (.*);

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // BEAT TAKEN AT THE CLASS PORTS AND BEAT LEAVING
  // A ready cycle without a beat inside a frame is a gap, marked on the next beat taken. The gap
  // is defined only while every first beat made ready is valid, as the bridge guarantees, so
  // lawful drops for good at the first ready first beat that is not valid.
  logic [BEAT_W-1:0] taken_beat;
  logic [       3:0] taken_classes;
  logic              taken_last;
  logic              in_frame;
  logic              gap_pending;
  logic              lawful;
  wire               ready_idle = (sel_tready & ~eg_tvalid) != 8'd0;
  always @(*) begin
    taken_beat = '0;
    taken_classes = 4'd0;
    taken_last = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (eg_tvalid[k] && sel_tready[k]) begin
        taken_beat = {
          gap_pending, eg_tuser[32*k+:32], eg_tlast[k], eg_tkeep[8*k+:8], eg_tdata[64*k+:64]
        };
        taken_classes = taken_classes + 4'd1;
        taken_last = eg_tlast[k];
      end
    end
  end
  wire taken = taken_classes != 4'd0;
  wire left = out_tvalid && out_tready;
  wire [BEAT_W-1:0] out_beat = {out_gap, out_tuser, out_tlast, out_tkeep, out_tdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame    <= 1'b0;
      gap_pending <= 1'b0;
      lawful      <= 1'b1;
    end else begin
      if (taken) in_frame <= !taken_last;
      if (taken) gap_pending <= 1'b0;
      else if (in_frame && ready_idle) gap_pending <= 1'b1;
      if (!in_frame && ready_idle) lawful <= 1'b0;
    end
  end

  // REFERENCE COUNT AND FOLLOWED BEAT
  logic [2:0] held;
  logic followed;
  logic gone;
  logic [2:0] ahead;
  logic [BEAT_W-1:0] followed_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held     <= 3'd0;
      followed <= 1'b0;
      gone     <= 1'b0;
      ahead    <= 3'd0;
    end else begin
      held <= held + {2'd0, taken} - {2'd0, left};
      if (!followed && !gone) begin
        if (watch && taken) begin
          followed      <= 1'b1;
          ahead         <= held - {2'd0, left};
          followed_beat <= taken_beat;
        end
      end else if (followed && left) begin
        if (ahead == 3'd0) begin
          followed <= 1'b0;
          gone     <= 1'b1;
        end else begin
          ahead <= ahead - 3'd1;
        end
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started && rst_n) begin
      p_one_class : assert (taken_classes <= 4'd1);
      p_no_overflow : assert (held <= 3'd4 && (held != 3'd4 || !taken || left));
      p_valid : assert (out_tvalid == (held != 3'd0));
      p_order :
      assert (!followed || ahead != 3'd0 ||
          out_beat[BEAT_W-2:0] == followed_beat[BEAT_W-2:0]);
      p_gap : assert (!lawful || !followed || ahead != 3'd0 || out_beat == followed_beat);

      // Helper invariants on the pointers, so that induction closes
      h_count : assert (u_client.count_q == held && ahead < 3'd4 && !(followed && gone));
      h_pointers : assert (u_client.write_q == u_client.read_q + held[1:0]);
      h_ahead : assert (!followed || ahead < held);
      h_valid_bits :
      assert (
          u_client.queue_valid_q[u_client.read_q] == (held > 3'd0) &&
          u_client.queue_valid_q[u_client.read_q + 2'd1] == (held > 3'd1) &&
          u_client.queue_valid_q[u_client.read_q + 2'd2] == (held > 3'd2) &&
          u_client.queue_valid_q[u_client.read_q + 2'd3] == (held > 3'd3));
      h_entry :
      assert (!followed || u_client.queue_q[u_client.read_q+ahead[1:0]][BEAT_W-2:0] ==
          followed_beat[BEAT_W-2:0]);
      h_entry_gap :
      assert (!lawful || !followed ||
          u_client.queue_q[u_client.read_q+ahead[1:0]] == followed_beat);
      h_frame : assert (!lawful || in_frame == u_client.cur_valid_q);
      h_gap : assert (!lawful || gap_pending == u_client.port_gap_q);
    end
  end

endmodule
