// Per-class queues of gate closes and the distance to the next close
module jmm_tas_fit (
    input wire clk,
    input wire rst_n,

    // TIME
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [47:0] time_prev_sec, // seconds of the previous cycle's time

    // CLOSES FOUND BY THE LOOKAHEAD WALKER, shifted time
    input wire [ 7:0] look_close,
    input wire [ 1:0] look_close_epoch,  // low bits of the seconds
    input wire [29:0] look_close_ns,
    input wire        look_close_far,    // two seconds or more before the time
    input wire        look_start,        // the close is at the start of a new or restarted list

    // CONSERVATIVE CLOSE
    input wire        clear,          // forget every queued close
    input wire        catching,       // lookahead walker not yet ahead
    input wire        gate_ev_valid,
    input wire [47:0] gate_ev_sec,
    input wire [29:0] gate_ev_ns,
    input wire        gate_active,    // gate walker runs a list
    input wire        guard_valid,    // a list start time is being computed
    input wire [ 1:0] guard_epoch,    // low bits of the seconds
    input wire [29:0] guard_ns,       // earliest start it can give

    // DISTANCE PER CLASS
    output reg  [  7:0] fit_none,  // no close within the lead
    output wire [111:0] fit_dist,  // ns to the next close, 14 bits per class, saturated
    output wire [  7:0] fit_min,   // distance covers a frame of 60 octets or less
    output reg          guard_on,  // every class is also held to the guard distance
    output reg  [ 13:0] guard_dist_q,
    output wire         guard_min
);

  // Shared definitions, of which each unit uses a few
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [29:0] NS_SEC = JMM_NS_PER_SEC[29:0];
  localparam [30:0] LEAD = JMM_GATE_LOOKAHEAD_NS[30:0];
  localparam integer DIST_W = 14;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [DIST_W-1:0] DIST_MIN_FRAME = 14'd58;  // 31 + W(60) rounded up

  // A queued close is {far, epoch[1:0], ns}. The lookahead walker offers each close at most M
  // ahead of the time, and one that is not far has seconds no more than one before the time's
  // when it is offered. It leaves the queue within about 2M, so whenever it is compared its
  // seconds lie between two before and one after the previous cycle's, and their two low bits
  // tell which. A far close has passed, and is taken as passed without its seconds.
  localparam integer CLOSE_W = 33;
  localparam integer FAR = 32;
  localparam integer EPOCH = 30;

  // PUSH PIPELINE
  // The wrap is decided on the walker's close time itself, so the second stage only carries it
  // into the epoch.
  wire [29:0] push1_ns;
  wire        push1_carry;
  reg  [ 7:0] push1_mask_q;
  reg  [ 1:0] push1_epoch_q;
  reg         push1_far_q;
  reg         push1_start_q;
  reg  [ 7:0] push2_mask_q;
  reg         push2_start_q;
  reg  [ 1:0] push2_epoch_q;
  reg  [29:0] push2_ns_q;
  reg         push2_far_q;

  jmm_tas_add_ns #(
      .STAGES(1)
  ) u_push (
      .clk    (clk),
      .time_ns(look_close_ns),
      .offset (LEAD),
      .sum_ns (push1_ns),
      .carry  (push1_carry)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push1_mask_q  <= 8'd0;
      push1_start_q <= 1'b0;
      push2_mask_q  <= 8'd0;
      push2_start_q <= 1'b0;
    end else begin
      push1_mask_q  <= clear ? 8'd0 : look_close;
      push1_start_q <= look_start && !clear;
      push2_mask_q  <= clear ? 8'd0 : push1_mask_q;
      push2_start_q <= push1_start_q && !clear;
    end
  end

  always @(posedge clk) begin
    push1_epoch_q <= look_close_epoch;
    push1_far_q   <= look_close_far;
    push2_epoch_q <= push1_epoch_q + {1'b0, push1_carry};
    push2_ns_q    <= push1_ns;
    push2_far_q   <= push1_far_q;
  end

  wire [CLOSE_W-1:0] push2_close = {push2_far_q, push2_epoch_q, push2_ns_q};

  // SECONDS AGAINST THE TIME
  // The four seconds a queued close can have are each compared with the time once for every
  // class. The index is the close's epoch less the low bits of the previous cycle's seconds, so
  // 0 stands for those seconds, 1 for one more, 2 for two less and 3 for one less.
  wire [47:0] prev_sec_next = time_prev_sec + 48'd1;
  wire [47:0] prev_sec_less1 = time_prev_sec - 48'd1;
  wire [47:0] prev_sec_less2 = time_prev_sec - 48'd2;
  wire [3:0] sec_same = {
    prev_sec_less1 == time_sec,
    prev_sec_less2 == time_sec,
    prev_sec_next == time_sec,
    time_prev_sec == time_sec
  };
  wire [3:0] sec_later = {
    prev_sec_less1 > time_sec,
    prev_sec_less2 > time_sec,
    prev_sec_next > time_sec,
    time_prev_sec > time_sec
  };

  // DISTANCE TO THE GATE WALKER'S NEXT EVENT
  // Taken from the walker's register as it stands, so an entry entered in the previous cycle is
  // judged with the time of its first cycle. Every class shares it.
  // The guard distance is applied to every class beside its own, so a parked gate walker that
  // waits for that start leaves the limit to it and reads as an event beyond the distance range.
  // A running gate walker without its next event still gives 0.
  wire gate_waits = !gate_ev_valid && !gate_active && guard_valid;
  wire [DIST_W-1:0] gate_dist = distance(
      gate_ev_valid || gate_waits,
      !gate_waits && gate_ev_sec == time_sec,
      !gate_waits && gate_ev_sec == prev_sec_next,
      gate_waits || gate_ev_sec > time_sec,
      gate_ev_ns,
      time_ns
  );

  // DISTANCE TO THE GUARD BOUND
  // The bound lies within about the guard of the time while it is valid, and its seconds are
  // read from their low bits as for a queued close.
  wire [1:0] guard_index = guard_epoch - time_prev_sec[1:0];
  wire [DIST_W-1:0] guard_dist = distance(
      guard_valid,
      sec_same[guard_index],
      guard_index == 2'd1,
      sec_later[guard_index],
      guard_ns,
      time_ns
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_on     <= 1'b0;
      guard_dist_q <= {DIST_W{1'b0}};
    end else begin
      guard_on     <= guard_valid && !clear;
      guard_dist_q <= guard_dist;
    end
  end

  assign guard_min = guard_dist_q >= DIST_MIN_FRAME;

  // NEW LIST START
  // Closes queued at or after the start are dropped. Queued and pushed closes lie within a
  // second of each other unless one is far, so the difference of their epochs orders them.
  function automatic not_before;
    input [CLOSE_W-1:0] close;
    input [CLOSE_W-1:0] start;
    reg [1:0] ahead;
    begin
      ahead = close[EPOCH+:2] - start[EPOCH+:2];
      if (start[FAR]) not_before = 1'b1;
      else if (close[FAR]) not_before = 1'b0;
      else if (ahead == 2'd0) not_before = close[29:0] >= start[29:0];
      else not_before = ahead != 2'd3;
    end
  endfunction

  // CLASS QUEUES
  genvar k;
  generate
    for (k = 0; k < JMM_NUM_CLASSES; k = k + 1) begin : g_class
      reg [1:0] count_q;
      reg [CLOSE_W-1:0] head_q;
      reg [CLOSE_W-1:0] tail_q;
      reg blind_q;
      reg [CLOSE_W-1:0] blind_close_q;
      reg head_passed_q;
      reg blind_passed_q;
      reg nc_valid_q;
      reg nc_none_q;
      reg [1:0] nc_epoch_q;
      reg [29:0] nc_ns_q;
      reg [DIST_W-1:0] dist_q;

      wire cautious = catching || blind_q;

      wire push = push2_mask_q[k];
      wire pop = head_passed_q && count_q != 2'd0;

      // Closes kept after the pop and a new list's start, then the push behind them
      wire head_keep = count_q != 2'd0 && !pop &&
          !(push2_start_q && not_before(head_q, push2_close));
      wire tail_keep = count_q == 2'd2 && !(push2_start_q && not_before(tail_q, push2_close));
      wire [1:0] kept = {1'b0, head_keep} + {1'b0, tail_keep};

      wire [CLOSE_W-1:0] nc_next = pop ? tail_q : head_q;
      wire [1:0] nc_index = nc_epoch_q - time_prev_sec[1:0];

      // A close is due once the time reaches it, and a far close at once.
      wire [1:0] head_index = head_q[EPOCH+:2] - time_prev_sec[1:0];
      wire [1:0] blind_index = blind_close_q[EPOCH+:2] - time_prev_sec[1:0];
      wire head_due = head_q[FAR] || !(sec_later[head_index] ||
          (sec_same[head_index] && head_q[29:0] > time_ns));
      wire blind_due = blind_close_q[FAR] || !(sec_later[blind_index] ||
          (sec_same[blind_index] && blind_close_q[29:0] > time_ns));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q        <= 2'd0;
          blind_q        <= 1'b0;
          head_passed_q  <= 1'b0;
          blind_passed_q <= 1'b0;
          nc_valid_q     <= 1'b0;
          nc_none_q      <= 1'b1;
          dist_q         <= {DIST_W{1'b0}};
          fit_none[k]    <= 1'b0;
        end else begin
          // Passed closes, compared on registers
          head_passed_q  <= head_keep && head_due;
          blind_passed_q <= blind_q && blind_due;

          // Queue update
          if (!head_keep) head_q <= tail_keep ? tail_q : push2_close;
          if (push && kept == 2'd1) tail_q <= push2_close;
          if (push && kept == 2'd2) begin
            blind_q       <= 1'b1;
            blind_close_q <= push2_close;
          end
          count_q <= (push && kept != 2'd2) ? kept + 2'd1 : kept;
          if (blind_passed_q && !(push && kept == 2'd2)) begin
            blind_q <= 1'b0;
          end
          if (clear) begin
            count_q       <= 2'd0;
            blind_q       <= 1'b0;
            head_passed_q <= 1'b0;
          end

          // NEXT CLOSE FROM THE QUEUE
          // A far close has passed, and a passed close gives a distance of 0.
          nc_valid_q <= head_keep && !clear && !nc_next[FAR];
          nc_none_q  <= kept == 2'd0 && !clear;
          nc_epoch_q <= nc_next[EPOCH+:2];
          nc_ns_q    <= nc_next[29:0];

          // DISTANCE
          fit_none[k] <= !cautious && nc_none_q;
          if (clear) dist_q <= {DIST_W{1'b0}};
          else if (cautious) dist_q <= gate_dist;
          else
            dist_q <= distance(
                nc_valid_q,
                sec_same[nc_index],
                nc_index == 2'd1,
                sec_later[nc_index],
                nc_ns_q,
                time_ns
            );
        end
      end

      assign fit_min[k] = dist_q >= DIST_MIN_FRAME;
      assign fit_dist[k*DIST_W+:DIST_W] = dist_q;
    end
  endgenerate

  // DISTANCE FROM THE TIME
  // The seconds of the close are the time's, those after the previous cycle's, or later.
  // The previous cycle's are one cycle old, which only misjudges a close a second away at the
  // wrap, and that one is far.
  function automatic [DIST_W-1:0] distance;
    input valid;
    input same_second;
    input next_second;
    input later_second;
    input [29:0] close_ns;
    input [29:0] now_ns;
    begin
      if (!valid) distance = {DIST_W{1'b0}};
      else if (same_second) distance = dist_sat({1'b0, close_ns} - {1'b0, now_ns});
      else if (next_second) distance = dist_sat({1'b0, close_ns} + {1'b0, NS_SEC} - {1'b0, now_ns});
      else if (later_second) distance = DIST_MAX;
      else distance = {DIST_W{1'b0}};
    end
  endfunction

  function automatic [DIST_W-1:0] dist_sat;
    input [30:0] diff;  // signed
    begin
      if (diff[30]) dist_sat = {DIST_W{1'b0}};
      else if (|diff[29:DIST_W]) dist_sat = DIST_MAX;
      else dist_sat = diff[DIST_W-1:0];
    end
  endfunction

endmodule
