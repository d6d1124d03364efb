// List start time after a request or a time step, with a bit-serial remainder
module jmm_tas_change (
    input wire clk,
    input wire rst_n,

    // REQUEST
    input wire        start,
    input wire        abort,
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [47:0] base_sec,
    input wire [29:0] base_ns,
    input wire [29:0] cycle,
    input wire [ 7:0] advance,   // held steady while busy

    // RESULT
    output reg        busy,
    output reg        done,
    output reg [47:0] start_sec,
    output reg [29:0] start_ns,
    output reg        hold_borrow,  // start less the hold advance lies in the second before
    output reg        hold_early,   // and before time zero
    output reg [29:0] hold_ns,
    output reg        look_borrow,  // the same for the start less the lookahead lead
    output reg        look_early,
    output reg [29:0] look_ns
);

  // Shared definitions, of which each unit uses a few
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [29:0] NS_SEC = JMM_NS_PER_SEC[29:0];
  localparam [30:0] GUARD = JMM_GATE_GUARD_NS[30:0];
  localparam [30:0] LEAD = JMM_GATE_LOOKAHEAD_NS[30:0];

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_GUARD = 4'd1;
  localparam [3:0] ST_WRAP = 4'd2;
  localparam [3:0] ST_COMPARE = 4'd3;
  localparam [3:0] ST_DIFF = 4'd4;
  localparam [3:0] ST_BORROW = 4'd5;
  localparam [3:0] ST_SCALE = 4'd6;
  localparam [3:0] ST_SECONDS = 4'd7;
  localparam [3:0] ST_JOIN = 4'd8;
  localparam [3:0] ST_PAD = 4'd9;
  localparam [3:0] ST_ADD = 4'd10;
  localparam [3:0] ST_CARRY = 4'd11;
  localparam [3:0] ST_SHIFT = 4'd12;
  localparam [3:0] ST_SHIFT_FIX = 4'd13;
  localparam [3:0] ST_OFFSET = 4'd14;

  reg         base_ahead;  // base at or after the request time plus the guard
  reg         carry_q;  // a sum carries into the next second
  reg         borrow_q;  // nanoseconds of the difference borrow a second
  reg  [ 3:0] state_q;
  reg  [ 5:0] count_q;
  reg  [47:0] base_sec_q;
  reg  [29:0] base_ns_q;
  reg  [29:0] cycle_q;
  reg  [47:0] x_sec_q;  // request time, then plus the guard
  reg  [29:0] x_ns_q;
  reg  [47:0] s_q;  // whole seconds of the difference
  reg  [30:0] n_q;  // nanoseconds of the difference
  reg  [29:0] scale_q;  // 10^9 mod C
  reg  [29:0] part_q;  // nanoseconds of the difference mod C
  reg  [29:0] rem_q;
  reg  [29:0] scale_bits_q;  // bits of 10^9, top first
  reg  [32:0] less1_q;  // scale less C, signed
  reg  [32:0] less2_q;  // scale less 2C, signed
  reg  [32:0] neg1_q;  // minus C
  reg  [32:0] neg2_q;  // minus 2C
  reg  [31:0] part_less_q;  // part less C, signed
  reg  [30:0] hold_diff_q;
  reg  [30:0] look_diff_q;

  // GUARD AND START SUMS
  // One adder serves both, the request time plus the guard and that plus the padding. The guard
  // goes through the remainder register, which is free until the seconds are reduced, so the
  // adder takes its operand from one register in every state.
  wire [29:0] sum_ns;
  wire        sum_carry;

  jmm_tas_add_ns #(
      .STAGES(0)
  ) u_sum (
      .clk    (clk),
      .time_ns(x_ns_q),
      .offset ({1'b0, rem_q}),
      .sum_ns (sum_ns),
      .carry  (sum_carry)
  );

  // DOUBLE AND REDUCE
  // Each step keeps its value below C with one subtract, or two in parallel for the seconds.
  // The bit under the sign of each difference is zero whenever the difference is kept.
  // verilator lint_off UNUSEDSIGNAL
  wire        scale_bit = scale_bits_q[29];
  wire [30:0] scale_twice = {scale_q, scale_bit};
  wire [31:0] scale_less = {1'b0, scale_twice} - {2'b00, cycle_q};
  wire [30:0] part_twice = {part_q, n_q[29]};
  wire [31:0] part_less = {1'b0, part_twice} - {2'b00, cycle_q};

  // The offsets less C and 2C are registered before the seconds, so each candidate is one add.
  wire        sec_bit = s_q[47];
  wire [32:0] rem_twice = {2'b00, rem_q, 1'b0};
  wire [32:0] rem_sum = rem_twice + (sec_bit ? {3'b000, scale_q} : 33'd0);
  wire [32:0] rem_less1 = rem_twice + (sec_bit ? less1_q : neg1_q);
  wire [32:0] rem_less2 = rem_twice + (sec_bit ? less2_q : neg2_q);

  wire [31:0] join_sum = {2'b00, rem_q} + {2'b00, part_q};
  wire [31:0] join_less = {2'b00, rem_q} + part_less_q;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      count_q    <= 6'd0;
      busy       <= 1'b0;
      done       <= 1'b0;
      base_ahead <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            x_sec_q    <= time_sec;
            x_ns_q     <= time_ns;
            rem_q      <= GUARD[29:0];
            base_sec_q <= base_sec;
            base_ns_q  <= base_ns;
            cycle_q    <= cycle;
            busy       <= 1'b1;
            state_q    <= ST_GUARD;
          end
        end
        ST_GUARD: begin
          x_ns_q  <= sum_ns;
          carry_q <= sum_carry;
          state_q <= ST_WRAP;
        end
        ST_WRAP: begin
          x_sec_q <= x_sec_q + {47'd0, carry_q};
          state_q <= ST_COMPARE;
        end
        ST_COMPARE: begin
          base_ahead <= {base_sec_q, base_ns_q} >= {x_sec_q, x_ns_q};
          borrow_q   <= x_ns_q < base_ns_q;
          state_q    <= ST_DIFF;
        end
        // A base ahead is the start as it stands. The remainder still runs, so every job takes
        // the same number of cycles and the fit check's guard bound covers the whole of it.
        ST_DIFF: begin
          if (base_ahead) begin
            start_sec <= base_sec_q;
            start_ns  <= base_ns_q;
          end
          s_q     <= x_sec_q - base_sec_q - {47'd0, borrow_q};
          n_q     <= {1'b0, x_ns_q} - {1'b0, base_ns_q} + (borrow_q ? {1'b0, NS_SEC} : 31'd0);
          state_q <= ST_BORROW;
        end
        ST_BORROW: begin
          scale_q      <= 30'd0;
          part_q       <= 30'd0;
          scale_bits_q <= NS_SEC;
          count_q      <= 6'd29;
          state_q      <= ST_SCALE;
        end

        // 10^9 mod C and the nanoseconds mod C, one bit per cycle, the bits shifted out at the top
        ST_SCALE: begin
          scale_q <= scale_less[31] ? scale_twice[29:0] : scale_less[29:0];
          part_q <= part_less[31] ? part_twice[29:0] : part_less[29:0];
          scale_bits_q <= {scale_bits_q[28:0], 1'b0};
          n_q <= {n_q[30], n_q[28:0], 1'b0};
          if (count_q == 6'd0) begin
            rem_q   <= 30'd0;
            count_q <= 6'd47;
            state_q <= ST_OFFSET;
          end else begin
            count_q <= count_q - 6'd1;
          end
        end
        ST_OFFSET: begin
          less1_q     <= {3'b000, scale_q} - {3'b000, cycle_q};
          less2_q     <= {3'b000, scale_q} - {2'b00, cycle_q, 1'b0};
          neg1_q      <= 33'd0 - {3'b000, cycle_q};
          neg2_q      <= 33'd0 - {2'b00, cycle_q, 1'b0};
          part_less_q <= {2'b00, part_q} - {2'b00, cycle_q};
          state_q     <= ST_SECONDS;
        end

        // seconds times 10^9 mod C, the bits shifted out at the top
        ST_SECONDS: begin
          if (!rem_less2[32]) rem_q <= rem_less2[29:0];
          else if (!rem_less1[32]) rem_q <= rem_less1[29:0];
          else rem_q <= rem_sum[29:0];
          s_q <= {s_q[46:0], 1'b0};
          if (count_q == 6'd0) begin
            state_q <= ST_JOIN;
          end else begin
            count_q <= count_q - 6'd1;
          end
        end
        ST_JOIN: begin
          rem_q   <= join_less[31] ? join_sum[29:0] : join_less[29:0];
          state_q <= ST_PAD;
        end
        ST_PAD: begin
          rem_q   <= (rem_q == 30'd0) ? 30'd0 : cycle_q - rem_q;
          state_q <= ST_ADD;
        end
        ST_ADD: begin
          if (!base_ahead) start_ns <= sum_ns;
          carry_q <= sum_carry;
          state_q <= ST_CARRY;
        end
        ST_CARRY: begin
          if (!base_ahead) start_sec <= x_sec_q + {47'd0, carry_q};
          state_q <= ST_SHIFT;
        end

        // shifted switch times of the hold and lookahead walkers
        ST_SHIFT: begin
          hold_diff_q <= {1'b0, start_ns} - {23'd0, advance};
          look_diff_q <= {1'b0, start_ns} - LEAD;
          state_q     <= ST_SHIFT_FIX;
        end
        default: begin
          {hold_early, hold_borrow, hold_ns} <= shift_back(start_sec, hold_diff_q);
          {look_early, look_borrow, look_ns} <= shift_back(start_sec, look_diff_q);
          done    <= 1'b1;
          busy    <= 1'b0;
          state_q <= ST_IDLE;
        end
      endcase
      if (abort) begin
        state_q <= ST_IDLE;
        busy    <= 1'b0;
        done    <= 1'b0;
      end
    end
  end

  // START LESS A LEAD
  // A shifted time before time zero is kept exact and flagged, because every walker event after
  // it is found by adding intervals to it. Its seconds read all ones.
  function automatic [31:0] shift_back;
    input [47:0] sec;
    input [30:0] diff;  // start ns less the lead, bit 30 a borrow
    begin
      if (diff[30]) shift_back = {sec == 48'd0, 1'b1, diff[29:0] + NS_SEC};
      else shift_back = {2'b00, diff[29:0]};
    end
  endfunction

endmodule
