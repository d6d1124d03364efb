// One walker over a gate control list, running at the time plus a fixed shift
module jmm_tas_walker (
    input wire clk,
    input wire rst_n,

    // TIME
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,

    // CONTROL
    input wire        park,       // stop and forget the list
    input wire        arm,        // next list start, time already shifted
    input wire        arm_bank,
    input wire [ 8:0] arm_len,
    input wire [29:0] arm_cycle,
    input wire [47:0] arm_sec,
    input wire [29:0] arm_ns,
    input wire        arm_early,  // start before time zero, its seconds all ones
    input wire [ 7:0] idle_gates, // gate states while no list runs
    input wire        idle_held,  // idle gates cannot change before the armed start

    // LIST READ PORT
    output reg         rd_req,
    output reg         rd_bank,
    output reg  [ 7:0] rd_addr,
    input  wire        rd_grant,
    input  wire        rd_valid,
    input  wire [41:0] rd_data,

    // STATE
    output reg         walk_enter,        // an entry was entered in this cycle
    output reg         walk_start,        // the entered entry starts a switched or restarted list
    output reg  [ 7:0] walk_gates,        // gate states of the entry in force
    output reg  [ 1:0] walk_op,
    output reg         walk_hold,         // hold bit kept as the list defines it
    output reg  [ 7:0] walk_index,
    output reg         walk_active,       // a list is running
    output wire        walk_ahead,        // ready with its next event still ahead
    output reg  [47:0] walk_ev_sec,       // next event, shifted time
    output reg  [29:0] walk_ev_ns,
    output reg         walk_ev_early,     // next event before time zero
    output reg         walk_ev_valid,
    output reg  [ 7:0] walk_close,        // classes closed by the entry entered a cycle ago
    output reg  [ 1:0] walk_close_epoch,  // low bits of the seconds of its start
    output reg  [29:0] walk_close_ns,
    output reg         walk_close_far,    // its start lies two seconds or more before the time
    output reg         walk_lag           // next event more than the lag bound behind the time
);

  // Shared definitions, of which each unit uses a few
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [30:0] LAG_MAX = JMM_GATE_LAG_MAX_NS[30:0];

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_ADD = 3'd1;
  localparam [2:0] PH_WRAP = 3'd2;
  localparam [2:0] PH_TRUNC = 3'd3;
  localparam [2:0] PH_SWITCH = 3'd4;

  localparam [1:0] NEXT_ENTRY = 2'd0;  // entry index + 1 of this list
  localparam [1:0] NEXT_WRAP = 2'd1;  // entry 0 at the cycle end
  localparam [1:0] NEXT_START = 2'd2;  // entry 0 of the armed list

  localparam [1:0] FOR_NONE = 2'd0;
  localparam [1:0] FOR_NEXT = 2'd1;
  localparam [1:0] FOR_START = 2'd2;

  // LIST IN USE
  reg  [ 8:0] len_q;
  reg  [29:0] cycle_q;
  reg  [ 7:0] e0_gates_q;
  reg  [ 1:0] e0_op_q;
  reg  [30:0] e0_ivl_q;

  // ARMED LIST START
  reg         sw_valid_q;
  reg         sw_bank_q;
  reg  [ 8:0] sw_len_q;
  reg  [29:0] sw_cycle_q;
  reg  [47:0] sw_sec_q;
  reg  [29:0] sw_ns_q;
  reg         sw_early_q;
  reg         sw_known_q;  // the gates until the start are those the walker holds
  reg         sw_fresh_q;  // start armed in the previous cycle
  reg         sw_e0_valid_q;
  reg  [ 7:0] sw_e0_gates_q;
  reg  [ 1:0] sw_e0_op_q;
  reg  [30:0] sw_e0_ivl_q;
  reg         reeval_q;
  reg         switch_due_q;  // the armed start time has passed

  // NEXT ENTRY
  reg  [ 1:0] next_kind_q;
  reg         next_valid_q;
  reg  [ 7:0] next_gates_q;
  reg  [ 1:0] next_op_q;
  reg  [30:0] next_ivl_q;

  // READS
  reg         want_next_q;
  reg  [ 7:0] want_addr_q;
  reg         want_start_q;
  reg  [ 1:0] inflight_q;  // purpose of the read in flight
  reg         busy_q;
  reg         raw_valid_q;
  reg  [ 1:0] raw_for_q;
  reg  [41:0] raw_q;

  reg         walk_bank;

  // NEAR TIMES
  // The times below lie at most one cycle time, so at most a second, after the next event when
  // they are used. Each keeps only the low bit of its seconds (its epoch), which tells whether
  // its seconds are the next event's or one more.
  reg         cend_epoch_q;  // end of the cycle in force
  reg  [29:0] cend_ns_q;

  // EVENT AFTER THE NEXT
  // The end of the next entry is worked out while its start is awaited, so the walker's next
  // event is known from the cycle after each entry is entered.
  reg         after_valid_q;
  reg  [ 1:0] after_kind_q;
  reg         after_epoch_q;
  reg  [29:0] after_ns_q;
  reg         after_cend_epoch_q;
  reg  [29:0] after_cend_ns_q;

  // END TIME PIPELINE
  // The next event does not move while the end of its entry is worked out, so it is the base.
  reg  [ 2:0] phase_q;
  reg         pipe_current_q;  // result is the end of the entry in force
  reg         pipe_own_start_q;  // the entry is the armed start itself
  reg  [30:0] ivl_q;
  reg         start_q;  // the entry begins a cycle
  reg         last_q;  // the entry is the last of its list
  reg  [29:0] pipe_cycle_q;
  wire [29:0] sum_ns;  // base plus the interval, from PH_WRAP on
  wire        sum_carry;
  wire [29:0] cend_sum_ns;  // base plus the cycle time, from PH_WRAP on
  wire        cend_sum_carry;
  reg         cand_epoch_q;
  reg  [29:0] cand_ns_q;
  reg         pipe_cend_epoch_q;
  reg  [29:0] pipe_cend_ns_q;
  reg  [ 1:0] cand_kind_q;

  // NEXT ENTRY PROPERTIES
  wire        next_start = next_kind_q == NEXT_START;
  wire        next_wrap = next_kind_q == NEXT_WRAP;
  wire        next_ready = next_start ? sw_e0_valid_q : next_valid_q;
  wire [ 7:0] next_gates = next_start ? sw_e0_gates_q : next_gates_q;
  wire [ 1:0] next_op = next_start ? sw_e0_op_q : next_op_q;
  wire [30:0] next_ivl = next_start ? sw_e0_ivl_q : next_ivl_q;
  wire [ 8:0] next_len = next_start ? sw_len_q : len_q;
  wire [29:0] next_cycle = next_start ? sw_cycle_q : cycle_q;
  wire [ 7:0] next_index = (next_start || next_wrap) ? 8'd0 : walk_index + 8'd1;
  wire        next_last = {1'b0, next_index} == next_len - 9'd1;

  // EVENT COMPARE
  // Both sides are registers, the time in the time unit and the event time here. A time before
  // time zero has its top bit clear, so it orders before every time of the time unit.
  // An event before a newly armed start is still taken on time while the two are compared.
  wire [78:0] time_key = {1'b1, time_sec, time_ns};
  wire [78:0] ev_key = {!walk_ev_early, walk_ev_sec, walk_ev_ns};
  wire [78:0] sw_key = {!sw_early_q, sw_sec_q, sw_ns_q};
  wire        before_start = ev_key < sw_key;
  wire        start_passed = time_key >= sw_key;
  wire        ready = walk_ev_valid && (!reeval_q || before_start) && next_ready;

  // CLOSES AT A LIST START
  // Unless the walker holds the gates in force until the start, every class that entry 0
  // closes is taken as closing there. A class that is open until the start then closes exactly
  // there, and a frame of a closed class is not eligible anyway.
  wire [7:0] start_gates = (next_start && !sw_known_q) ? 8'hFF : walk_gates;

  // SWITCH WHILE BEHIND
  // A walker still in the old list when the armed start time passes drops the old entries it
  // has not reached, and the end time being worked out, and takes the start next. A switch
  // therefore never waits for a list that the walker lags.
  wire        jump;
  assign jump = switch_due_q && sw_valid_q && sw_e0_valid_q && walk_active &&
      next_kind_q != NEXT_START && !park && !arm;

  wire hit = ready && !park && !jump && time_key >= ev_key;
  wire pipe_load = phase_q == PH_IDLE && !park && !arm && !jump && ready && !after_valid_q;

  assign walk_ahead = ready && !park && !hit;

  // SECONDS OF THE NEAR TIMES
  wire [47:0] ev_sec_next = walk_ev_sec + 48'd1;
  wire cand_later = cand_epoch_q != walk_ev_sec[0];
  wire pipe_cend_later = pipe_cend_epoch_q != walk_ev_sec[0];
  wire [47:0] cand_sec = cand_later ? ev_sec_next : walk_ev_sec;
  wire cand_early = walk_ev_early && !cand_later;

  // TRUNCATION AT THE CYCLE END
  wire past_cend = last_q || ({cand_later, cand_ns_q} >= {pipe_cend_later, pipe_cend_ns_q});
  wire        past_switch = sw_valid_q && !pipe_own_start_q &&
      {!cand_early, cand_sec, cand_ns_q} >= sw_key;
  wire [1:0] end_kind = past_switch ? NEXT_START : cand_kind_q;

  // END OF THE ENTERED ENTRY AT A HIT
  // A result finishing in the cycle of the hit is used as if it had been kept. An end at the
  // armed start is that start itself.
  wire end_now = phase_q == PH_SWITCH && !pipe_current_q;
  wire known_valid = after_valid_q || end_now;
  wire [1:0] known_kind = end_now ? end_kind : after_kind_q;
  wire known_epoch = end_now ? cand_epoch_q : after_epoch_q;
  wire [47:0] known_sec = (known_kind == NEXT_START) ? sw_sec_q :
      ((known_epoch != walk_ev_sec[0]) ? ev_sec_next : walk_ev_sec);
  wire known_early = (known_kind == NEXT_START) ? sw_early_q :
      (walk_ev_early && known_epoch == walk_ev_sec[0]);
  wire [29:0] known_ns = end_now ? (past_switch ? sw_ns_q : cand_ns_q) : after_ns_q;
  wire known_cend_epoch = end_now ? pipe_cend_epoch_q : after_cend_epoch_q;
  wire [29:0] known_cend_ns = end_now ? pipe_cend_ns_q : after_cend_ns_q;

  // CLOSE FAR BEHIND
  // The seconds count modulo 2^48, so an event just past their wrap is ahead, not far behind.
  wire [47:0] ev_behind_sec = time_sec - walk_ev_sec;
  wire ev_far = ev_behind_sec >= 48'd2 && !ev_behind_sec[47];

  // READ DATA CLAMP
  // An interval longer than the cycle time is cut to it, so one conditional subtract of 10^9 is
  // enough after the add.
  wire [31:0] raw_ivl = raw_q[41:10];
  wire [29:0] raw_cycle = raw_for_q == FOR_START ? sw_cycle_q : cycle_q;
  wire [30:0] raw_ivl_clamped = (raw_ivl > {2'b00, raw_cycle}) ? {1'b0, raw_cycle} : raw_ivl[30:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PH_IDLE;
      pipe_current_q <= 1'b0;
      walk_enter     <= 1'b0;
      walk_start     <= 1'b0;
      walk_gates     <= 8'd0;
      walk_op        <= 2'd0;
      walk_hold      <= 1'b0;
      walk_index     <= 8'd0;
      walk_active    <= 1'b0;
      walk_bank      <= 1'b0;
      walk_ev_valid  <= 1'b0;
      walk_ev_early  <= 1'b0;
      walk_close     <= 8'd0;
      sw_valid_q     <= 1'b0;
      sw_early_q     <= 1'b0;
      sw_known_q     <= 1'b0;
      sw_fresh_q     <= 1'b0;
      sw_e0_valid_q  <= 1'b0;
      reeval_q       <= 1'b0;
      switch_due_q   <= 1'b0;
      next_kind_q    <= NEXT_ENTRY;
      next_valid_q   <= 1'b0;
      after_valid_q  <= 1'b0;
      want_next_q    <= 1'b0;
      want_start_q   <= 1'b0;
      inflight_q     <= FOR_NONE;
      busy_q         <= 1'b0;
      raw_valid_q    <= 1'b0;
      raw_for_q      <= FOR_NONE;
      rd_req         <= 1'b0;
      rd_bank        <= 1'b0;
      rd_addr        <= 8'd0;
      len_q          <= 9'd1;
      cycle_q        <= 30'd1;
    end else begin
      walk_enter   <= hit;
      walk_start   <= hit && next_start;
      walk_close   <= hit ? (start_gates & ~next_gates) : 8'd0;
      raw_valid_q  <= 1'b0;
      sw_fresh_q   <= arm && walk_active;

      // The compare takes its own stage, so a start is taken while behind one cycle late.
      switch_due_q <= sw_valid_q && !arm && !park && start_passed;

      // A start already passed when it was armed can follow entries that a running walker
      // entered after it.
      if (sw_fresh_q && start_passed) sw_known_q <= 1'b0;

      // READ REQUESTS
      // One read per walker is in flight. A list start outranks the next entry because the armed
      // start may be close.
      if (rd_req && rd_grant) begin
        rd_req <= 1'b0;
      end
      if (rd_valid) begin
        busy_q      <= 1'b0;
        raw_valid_q <= inflight_q != FOR_NONE;
        raw_for_q   <= inflight_q;
        inflight_q  <= FOR_NONE;
      end
      if (!park && !busy_q && !rd_req && want_start_q) begin
        rd_req       <= 1'b1;
        rd_bank      <= sw_bank_q;
        rd_addr      <= 8'd0;
        busy_q       <= 1'b1;
        inflight_q   <= FOR_START;
        want_start_q <= 1'b0;
      end else if (!park && !busy_q && !rd_req && want_next_q) begin
        rd_req      <= 1'b1;
        rd_bank     <= walk_bank;
        rd_addr     <= want_addr_q;
        busy_q      <= 1'b1;
        inflight_q  <= FOR_NEXT;
        want_next_q <= 1'b0;
      end
      if (raw_valid_q && raw_for_q == FOR_START) begin
        sw_e0_valid_q <= 1'b1;
        sw_e0_gates_q <= raw_q[7:0];
        sw_e0_op_q    <= raw_q[9:8];
        sw_e0_ivl_q   <= raw_ivl_clamped;
      end
      if (raw_valid_q && raw_for_q == FOR_NEXT) begin
        next_valid_q <= 1'b1;
        next_gates_q <= raw_q[7:0];
        next_op_q    <= raw_q[9:8];
        next_ivl_q   <= raw_ivl_clamped;
      end

      // END TIME PIPELINE
      if (pipe_load) begin
        pipe_current_q   <= hit;
        pipe_own_start_q <= next_start;
        ivl_q            <= next_ivl;
        start_q          <= next_start || next_wrap;
        last_q           <= next_last;
        pipe_cycle_q     <= next_cycle;
        phase_q          <= PH_ADD;
      end
      case (phase_q)
        PH_ADD: begin
          phase_q <= PH_WRAP;
        end
        PH_WRAP: begin
          cand_epoch_q <= walk_ev_sec[0] ^ sum_carry;
          cand_ns_q    <= sum_ns;
          if (start_q) begin
            pipe_cend_epoch_q <= walk_ev_sec[0] ^ cend_sum_carry;
            pipe_cend_ns_q    <= cend_sum_ns;
          end else begin
            pipe_cend_epoch_q <= cend_epoch_q;
            pipe_cend_ns_q    <= cend_ns_q;
          end
          phase_q <= PH_TRUNC;
        end
        PH_TRUNC: begin
          if (past_cend) begin
            cand_epoch_q <= pipe_cend_epoch_q;
            cand_ns_q    <= pipe_cend_ns_q;
            cand_kind_q <= NEXT_WRAP;
          end else begin
            cand_kind_q <= NEXT_ENTRY;
          end
          phase_q <= PH_SWITCH;
        end
        PH_SWITCH: begin
          phase_q <= PH_IDLE;
          if (sw_valid_q && !arm) reeval_q <= 1'b0;
          if (pipe_current_q) begin
            walk_ev_valid <= 1'b1;
            walk_ev_sec   <= past_switch ? sw_sec_q : cand_sec;
            walk_ev_ns    <= past_switch ? sw_ns_q : cand_ns_q;
            walk_ev_early <= past_switch ? sw_early_q : cand_early;
            cend_epoch_q  <= pipe_cend_epoch_q;
            cend_ns_q     <= pipe_cend_ns_q;
            next_kind_q   <= end_kind;
            if (end_kind != NEXT_ENTRY) begin
              want_next_q <= 1'b0;
              if (inflight_q == FOR_NEXT) inflight_q <= FOR_NONE;
            end
            if (end_kind == NEXT_WRAP) begin
              next_valid_q <= 1'b1;
              next_gates_q <= e0_gates_q;
              next_op_q    <= e0_op_q;
              next_ivl_q   <= e0_ivl_q;
            end
          end else begin
            after_valid_q      <= !arm;
            after_kind_q       <= end_kind;
            after_epoch_q      <= cand_epoch_q;
            after_ns_q         <= past_switch ? sw_ns_q : cand_ns_q;
            after_cend_epoch_q <= pipe_cend_epoch_q;
            after_cend_ns_q    <= pipe_cend_ns_q;
          end
        end
        default: begin
          // A start armed while waiting is compared with the pending event.
          if (reeval_q && !arm && !pipe_load) begin
            reeval_q <= 1'b0;
            if (walk_ev_valid && !before_start) begin
              walk_ev_sec   <= sw_sec_q;
              walk_ev_ns    <= sw_ns_q;
              walk_ev_early <= sw_early_q;
              next_kind_q   <= NEXT_START;
              after_valid_q <= 1'b0;
            end
          end
        end
      endcase

      // TAKE THE START NOW
      if (jump) begin
        phase_q        <= PH_IDLE;
        pipe_current_q <= 1'b0;
        walk_ev_valid  <= 1'b1;
        walk_ev_sec    <= sw_sec_q;
        walk_ev_ns     <= sw_ns_q;
        walk_ev_early  <= sw_early_q;
        next_kind_q    <= NEXT_START;
        sw_known_q     <= 1'b0;
        reeval_q       <= 1'b0;
        after_valid_q  <= 1'b0;
        want_next_q    <= 1'b0;
        if (inflight_q == FOR_NEXT) inflight_q <= FOR_NONE;
      end

      // ENTER THE NEXT ENTRY
      if (hit) begin
        walk_gates <= next_gates;
        walk_op    <= next_op;
        walk_index <= next_index;
        if (next_start) begin
          walk_hold  <= next_op == JMM_GCL_OP_HOLD;
          walk_bank  <= sw_bank_q;
          len_q      <= sw_len_q;
          cycle_q    <= sw_cycle_q;
          e0_gates_q <= sw_e0_gates_q;
          e0_op_q    <= sw_e0_op_q;
          e0_ivl_q   <= sw_e0_ivl_q;
          sw_valid_q <= 1'b0;
        end else if (next_op == JMM_GCL_OP_HOLD) begin
          walk_hold <= 1'b1;
        end else if (next_op == JMM_GCL_OP_RELEASE) begin
          walk_hold <= 1'b0;
        end
        walk_active      <= 1'b1;
        walk_close_epoch <= walk_ev_sec[1:0];
        walk_close_ns    <= walk_ev_ns;
        walk_close_far   <= ev_far;
        after_valid_q    <= 1'b0;
        if (inflight_q == FOR_NEXT) inflight_q <= FOR_NONE;

        if (known_valid) begin
          // end of the entered entry already known
          walk_ev_sec   <= known_sec;
          walk_ev_ns    <= known_ns;
          walk_ev_early <= known_early;
          cend_epoch_q <= known_cend_epoch;
          cend_ns_q    <= known_cend_ns;
          next_kind_q <= known_kind;
          case (known_kind)
            NEXT_ENTRY: begin
              next_valid_q <= 1'b0;
              want_next_q  <= 1'b1;
              want_addr_q  <= next_index + 8'd1;
            end
            NEXT_WRAP: begin
              next_valid_q <= 1'b1;
              next_gates_q <= next_start ? sw_e0_gates_q : e0_gates_q;
              next_op_q    <= next_start ? sw_e0_op_q : e0_op_q;
              next_ivl_q   <= next_start ? sw_e0_ivl_q : e0_ivl_q;
            end
            default: begin
              want_next_q <= 1'b0;
            end
          endcase
        end else begin
          // end still being worked out, prefetch on the assumption that no wrap follows
          walk_ev_valid <= 1'b0;
          if (phase_q != PH_IDLE) pipe_current_q <= 1'b1;
          if (next_last) begin
            next_kind_q  <= NEXT_WRAP;
            next_valid_q <= 1'b1;
            next_gates_q <= next_start ? sw_e0_gates_q : e0_gates_q;
            next_op_q    <= next_start ? sw_e0_op_q : e0_op_q;
            next_ivl_q   <= next_start ? sw_e0_ivl_q : e0_ivl_q;
          end else begin
            next_kind_q  <= NEXT_ENTRY;
            next_valid_q <= 1'b0;
            want_next_q  <= 1'b1;
            want_addr_q  <= next_index + 8'd1;
          end
        end
      end

      // ARM A LIST START
      if (arm) begin
        sw_valid_q    <= 1'b1;
        sw_bank_q     <= arm_bank;
        sw_len_q      <= arm_len;
        sw_cycle_q    <= arm_cycle;
        sw_sec_q      <= arm_sec;
        sw_ns_q       <= arm_ns;
        sw_early_q    <= arm_early;
        sw_known_q    <= walk_active ? walk_ev_valid : idle_held;
        sw_e0_valid_q <= 1'b0;
        want_start_q  <= 1'b1;
        reeval_q      <= 1'b1;
        after_valid_q <= 1'b0;
        if (!pipe_current_q) phase_q <= PH_IDLE;
        if (inflight_q == FOR_START) inflight_q <= FOR_NONE;
        if (!walk_ev_valid && phase_q == PH_IDLE) begin
          walk_ev_valid <= 1'b1;
          walk_ev_sec   <= arm_sec;
          walk_ev_ns    <= arm_ns;
          walk_ev_early <= arm_early;
          next_kind_q   <= NEXT_START;
          reeval_q      <= 1'b0;
        end
      end

      // PARK
      // A read already granted still returns, so the walker stays busy and drops its data.
      if (park) begin
        if (rd_req && !rd_grant) begin
          rd_req <= 1'b0;
          busy_q <= 1'b0;
        end
        phase_q        <= PH_IDLE;
        pipe_current_q <= 1'b0;
        walk_active    <= 1'b0;
        walk_hold      <= 1'b0;
        walk_ev_valid  <= 1'b0;
        walk_ev_early  <= 1'b0;
        sw_valid_q     <= 1'b0;
        sw_known_q     <= 1'b0;
        sw_e0_valid_q  <= 1'b0;
        reeval_q       <= 1'b0;
        next_valid_q   <= 1'b0;
        after_valid_q  <= 1'b0;
        want_next_q    <= 1'b0;
        want_start_q   <= 1'b0;
        inflight_q     <= FOR_NONE;
        walk_enter     <= 1'b0;
        walk_start     <= 1'b0;
        walk_close     <= 8'd0;
      end
      if (!walk_active || park) begin
        walk_gates <= idle_gates;
        walk_op    <= JMM_GCL_OP_SET;
      end
      if (hit) begin
        walk_gates <= next_gates;
        walk_op    <= next_op;
      end
    end
  end

  // END TIME SUMS
  // Registered in PH_ADD and taken in PH_WRAP
  jmm_tas_add_ns #(
      .STAGES(1)
  ) u_sum (
      .clk    (clk),
      .time_ns(walk_ev_ns),
      .offset (ivl_q),
      .sum_ns (sum_ns),
      .carry  (sum_carry)
  );

  jmm_tas_add_ns #(
      .STAGES(1)
  ) u_cend_sum (
      .clk    (clk),
      .time_ns(walk_ev_ns),
      .offset ({1'b0, pipe_cycle_q}),
      .sum_ns (cend_sum_ns),
      .carry  (cend_sum_carry)
  );

  // LAG
  // The event time plus the bound is formed, wrapped and compared in three stages of its own. A
  // compare is skipped for an event that moved in the cycle it was taken, so a switch never
  // raises the flag from the event it left.
  // The seconds go down the stages only as their order against the time's seconds and the
  // next second. Two cycles without a step move the time by less than a second, and a step
  // stops the compare, so the last stage knows which of the two the time has reached.
  reg         late_valid_q;
  reg         late_wrapped_valid_q;
  wire [29:0] late_ns;
  wire        late_carry;
  reg  [ 7:0] late_order_q;  // event and event + 1 s against time and time + 1 s
  reg  [ 1:0] late_time_epoch_q;  // low bit of the seconds of the time, two cycles
  reg  [29:0] late_wrapped_ns_q;
  reg  [ 3:0] late_wrapped_order_q;

  jmm_tas_add_ns #(
      .STAGES(1)
  ) u_late_sum (
      .clk    (clk),
      .time_ns(walk_ev_ns),
      .offset (LAG_MAX),
      .sum_ns (late_ns),
      .carry  (late_carry)
  );

  wire [47:0] time_sec_next = time_sec + 48'd1;
  wire [7:0] ev_order = {
    ev_sec_next > time_sec_next,
    ev_sec_next == time_sec_next,
    ev_sec_next > time_sec,
    ev_sec_next == time_sec,
    walk_ev_sec > time_sec_next,
    walk_ev_sec == time_sec_next,
    walk_ev_sec > time_sec,
    walk_ev_sec == time_sec
  };
  wire second_passed = time_sec[0] != late_time_epoch_q[1];
  wire late_later = second_passed ? late_wrapped_order_q[3] : late_wrapped_order_q[1];
  wire late_same = second_passed ? late_wrapped_order_q[2] : late_wrapped_order_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q         <= 1'b0;
      late_wrapped_valid_q <= 1'b0;
      walk_lag             <= 1'b0;
    end else begin
      late_valid_q <= walk_ev_valid && walk_active && !park && !arm && !hit && !jump;
      late_wrapped_valid_q <= late_valid_q && !park && !arm;
      walk_lag             <= late_wrapped_valid_q && walk_active && !park && !arm &&
          !late_later && (!late_same || time_ns > late_wrapped_ns_q);
    end
  end

  always @(posedge clk) begin
    late_order_q         <= ev_order;
    late_time_epoch_q    <= {late_time_epoch_q[0], time_sec[0]};
    late_wrapped_ns_q    <= late_ns;
    late_wrapped_order_q <= late_carry ? late_order_q[7:4] : late_order_q[3:0];
  end

  // READ DATA
  always @(posedge clk) begin
    if (rd_valid) raw_q <= rd_data;
  end

endmodule
