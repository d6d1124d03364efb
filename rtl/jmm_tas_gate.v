// Gate control: three walkers, list changes, restarts, hold and the close distances
module jmm_tas_gate (
    input wire clk,
    input wire rst_n,

    // TIME
    input wire [47:0] tsu_time_sec,
    input wire [29:0] tsu_time_ns,
    input wire        tsu_time_step,

    // CONFIGURATION
    input wire        csr_gate_enable,
    input wire        csr_gate_change_req,
    input wire [ 7:0] csr_gate_admin_states,
    input wire [ 8:0] csr_gate_admin_len,
    input wire [29:0] csr_gate_admin_cycle,
    input wire [47:0] csr_gate_admin_base_sec,
    input wire [29:0] csr_gate_admin_base_ns,
    input wire [ 7:0] csr_gate_hold_advance,

    // STATUS
    output reg         tas_gate_pending,
    output reg         tas_gate_running,
    output reg         tas_gate_restart,
    output wire [ 7:0] tas_gate_states,
    output wire [ 7:0] tas_gate_index,
    output reg         tas_gate_oper_bank,
    output reg         tas_gate_swap,
    output reg         tas_gate_change_error,
    output reg         tas_gate_change_valid,
    output reg  [47:0] tas_gate_change_sec,
    output reg  [29:0] tas_gate_change_ns,

    // LIST READ PORT
    output wire        tas_gcl_rd_en,
    output wire        tas_gcl_rd_bank,
    output wire [ 7:0] tas_gcl_rd_addr,
    input  wire [41:0] csr_gcl_rd_data,
    input  wire        csr_gcl_claim,    // APB takes the port in the next cycle

    // TO THE SELECTION
    output wire         gate_hold,
    output wire [  7:0] fit_none,
    output wire [111:0] fit_dist,
    output wire [  7:0] fit_min,
    output wire         guard_on,
    output wire [ 13:0] guard_dist,
    output wire         guard_min
);

  // Shared definitions, of which each unit uses a few
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GATE = 0;
  localparam integer HOLD = 1;
  localparam integer LOOK = 2;

  // WALKER SIGNALS
  reg  [ 2:0] park;
  reg  [ 2:0] arm;
  reg  [ 2:0] arm_bank;
  reg  [ 8:0] arm_len                                                      [0:2];
  reg  [29:0] arm_cycle                                                    [0:2];
  reg  [ 2:0] arm_change_q;  // armed start is the change, else the restart
  wire [47:0] arm_sec                                                      [0:2];
  wire [29:0] arm_ns                                                       [0:2];
  wire [ 2:0] arm_early;
  wire [ 2:0] rd_req;
  wire [ 2:0] rd_bank;
  wire [ 7:0] rd_addr                                                      [0:2];
  wire [ 2:0] rd_grant;
  wire [ 2:0] rd_valid;
  wire [ 2:0] walk_enter;
  wire [ 2:0] walk_start;
  wire [ 7:0] walk_gates                                                   [0:2];
  wire [ 1:0] walk_op                                                      [0:2];
  wire [ 2:0] walk_hold;
  wire [ 7:0] walk_index                                                   [0:2];
  wire [ 2:0] walk_active;
  wire [ 2:0] walk_ahead;
  wire [47:0] walk_ev_sec                                                  [0:2];
  wire [29:0] walk_ev_ns                                                   [0:2];
  wire [ 2:0] walk_ev_early;
  wire [ 2:0] walk_ev_valid;
  wire [ 7:0] walk_close                                                   [0:2];
  wire [ 1:0] walk_close_epoch                                             [0:2];
  wire [29:0] walk_close_ns                                                [0:2];
  wire [ 2:0] walk_close_far;
  wire [ 2:0] walk_lag;

  wire        step = tsu_time_step && csr_gate_enable;
  wire        lag_restart;

  genvar w;
  generate
    for (w = 0; w < 3; w = w + 1) begin : g_walker
      jmm_tas_walker u_walker (
          .clk             (clk),
          .rst_n           (rst_n),
          .time_sec        (tsu_time_sec),
          .time_ns         (tsu_time_ns),
          .park            (park[w] || step || !csr_gate_enable),
          .arm             (arm[w]),
          .arm_bank        (arm_bank[w]),
          .arm_len         (arm_len[w]),
          .arm_cycle       (arm_cycle[w]),
          .arm_sec         (arm_sec[w]),
          .arm_ns          (arm_ns[w]),
          .arm_early       (arm_early[w]),
          .idle_gates      (csr_gate_admin_states),
          .idle_held       (tas_gate_pending),
          .rd_req          (rd_req[w]),
          .rd_bank         (rd_bank[w]),
          .rd_addr         (rd_addr[w]),
          .rd_grant        (rd_grant[w]),
          .rd_valid        (rd_valid[w]),
          .rd_data         (csr_gcl_rd_data),
          .walk_enter      (walk_enter[w]),
          .walk_start      (walk_start[w]),
          .walk_gates      (walk_gates[w]),
          .walk_op         (walk_op[w]),
          .walk_hold       (walk_hold[w]),
          .walk_index      (walk_index[w]),
          .walk_active     (walk_active[w]),
          .walk_ahead      (walk_ahead[w]),
          .walk_ev_sec     (walk_ev_sec[w]),
          .walk_ev_ns      (walk_ev_ns[w]),
          .walk_ev_early   (walk_ev_early[w]),
          .walk_ev_valid   (walk_ev_valid[w]),
          .walk_close      (walk_close[w]),
          .walk_close_epoch(walk_close_epoch[w]),
          .walk_close_ns   (walk_close_ns[w]),
          .walk_close_far  (walk_close_far[w]),
          .walk_lag        (walk_lag[w])
      );
    end
  endgenerate

  // READ ARBITER
  wire [23:0] rd_addr_all = {rd_addr[LOOK], rd_addr[HOLD], rd_addr[GATE]};

  jmm_tas_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_req         (rd_req),
      .rd_bank        (rd_bank),
      .rd_addr        (rd_addr_all),
      .rd_grant       (rd_grant),
      .rd_valid       (rd_valid),
      .tas_gcl_rd_en  (tas_gcl_rd_en),
      .tas_gcl_rd_bank(tas_gcl_rd_bank),
      .tas_gcl_rd_addr(tas_gcl_rd_addr),
      .csr_gcl_claim  (csr_gcl_claim)
  );

  // START TIME COMPUTATION
  // The unit takes its operands in the cycle after the job is chosen, straight from the
  // registers that hold them, because none of them is written in that cycle. It reads the hold
  // advance while it runs, which can only be written with the gate disabled, and that ends the
  // job. The request and step times keep only the low bit of their seconds, because a job
  // starts well within a second of them and a time step takes them again.
  reg         job_start;
  reg         job_is_change_q;
  wire        job_epoch;
  wire [47:0] job_sec;
  wire [29:0] job_ns;
  wire [47:0] job_base_sec;
  wire [29:0] job_base_ns;
  wire [29:0] job_cycle;
  wire        calc_busy;
  wire        calc_done;
  wire [47:0] calc_sec;
  wire [29:0] calc_ns;
  wire        calc_hold_borrow;
  wire        calc_hold_early;
  wire [29:0] calc_hold_ns;
  wire        calc_look_borrow;
  wire        calc_look_early;
  wire [29:0] calc_look_ns;
  reg         calc_abort;

  jmm_tas_change u_change (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (job_start),
      .abort      (calc_abort),
      .time_sec   (job_sec),
      .time_ns    (job_ns),
      .base_sec   (job_base_sec),
      .base_ns    (job_base_ns),
      .cycle      (job_cycle),
      .advance    (csr_gate_hold_advance),
      .busy       (calc_busy),
      .done       (calc_done),
      .start_sec  (calc_sec),
      .start_ns   (calc_ns),
      .hold_borrow(calc_hold_borrow),
      .hold_early (calc_hold_early),
      .hold_ns    (calc_hold_ns),
      .look_borrow(calc_look_borrow),
      .look_early (calc_look_early),
      .look_ns    (calc_look_ns)
  );

  // CONTROL STATE
  reg need_restart_q;  // restart time still to compute
  reg need_change_q;  // change time still to compute
  reg change_is_request_q;  // error of the request not yet reported
  wire request_error;  // base near or past at the request
  reg change_defer_q;  // change time known, restart time still to come
  reg change_go_q;  // arm the change time now known
  reg request_epoch_q;
  reg [29:0] request_ns_q;
  reg step_epoch_q;
  reg [29:0] step_ns_q;
  reg [8:0] oper_len_q;
  reg [29:0] oper_cycle_q;
  reg [47:0] oper_base_sec_q;
  reg [29:0] oper_base_ns_q;
  reg restart_known_q;  // restart times below are armed or waiting
  reg [47:0] restart_sec_q;
  reg [29:0] restart_ns_q;
  reg restart_hold_borrow_q;  // hold start in the second before the restart's
  reg restart_hold_early_q;  // and before time zero
  reg [29:0] restart_hold_ns_q;
  reg restart_look_borrow_q;
  reg restart_look_early_q;
  reg [29:0] restart_look_ns_q;
  reg [2:0] restart_wait_q;  // walker has the restart armed and not yet entered
  reg [2:0] change_wait_q;  // walker still to be armed with the change
  reg [2:0] change_armed_q;  // walker has the change armed
  reg change_hold_borrow_q;
  reg change_hold_early_q;
  reg [29:0] change_hold_ns_q;
  reg change_look_borrow_q;
  reg change_look_early_q;
  reg [29:0] change_look_ns_q;
  reg [9:0] pending_holds_q;  // two's complement, below zero while the gate walker is ahead
  reg catching_q;
  reg clear_fit_q;
  reg [8:0] start_holds_q;  // Set-And-Hold-MAC entries the hold walker entered since its start

  wire request = csr_gate_change_req && csr_gate_enable && !tas_gate_pending;
  wire change_first = {tas_gate_change_sec, tas_gate_change_ns} <= {restart_sec_q, restart_ns_q};
  wire gate_switch = walk_start[GATE] && change_armed_q[GATE] && csr_gate_enable;
  // A walker that enters its restart in this cycle is past it, and takes the change now.
  wire [2:0] restart_still_wait = restart_wait_q & ~walk_start;

  // LAG
  // A walker past the lag bound has the running list restarted at its next cycle start after
  // the guard. The walkers go on with the list meanwhile, and take the restart when its time
  // comes even if they are still behind. A change requested meanwhile replaces it.
  reg lag_busy_q;  // restart for the lag computed or armed, not yet entered
  assign lag_restart = csr_gate_enable && !tsu_time_step && !request && tas_gate_running &&
      !tas_gate_pending && !tas_gate_restart && !need_restart_q && !lag_busy_q &&
      (|walk_lag);

  // LOOKAHEAD BEHIND
  // A lookahead walker that enters an entry a cycle or more after its time offers the close
  // late, so the fit check takes the conservative close until the walker is ahead again.
  reg [47:0] time_prev_sec_q;  // time of the previous cycle, also for the fit check
  reg [29:0] time_prev_ns_q;
  reg        look_behind_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_behind_q <= 1'b0;
    end else begin
      look_behind_q <= csr_gate_enable && walk_active[LOOK] && walk_ev_valid[LOOK] && !park[LOOK] &&
          !arm[LOOK] && !step && (walk_ev_early[LOOK] ||
          {time_prev_sec_q, time_prev_ns_q} >= {walk_ev_sec[LOOK], walk_ev_ns[LOOK]});
    end
  end

  always @(posedge clk) begin
    time_prev_sec_q <= tsu_time_sec;
    time_prev_ns_q  <= tsu_time_ns;
  end

  // GUARD BOUND
  // While a change or restart time is computed, its list start lies no earlier than the time
  // of the request, step or lag plus the guard, and the fit check may take that as a close.
  // The first of these times is kept until the gate walker has compared the armed start with
  // its next event, which takes up to five cycles after the arm while it works out an end.
  // Once nothing is left to compute, the bound moves to the armed start in the cycle after the
  // arm, so the computation's bound ends with it. A request in those cycles takes the first
  // time back, because its own start can come before the armed one, and a request or lag in
  // the last cycle of the bound keeps it.
  reg         guard_valid_q;
  reg         guard_moved_q;  // bound holds the armed start
  reg  [ 4:0] guard_arm_q;  // gate walker armed in one of the last five cycles
  reg  [ 1:0] guard_epoch_q;
  reg  [29:0] guard_ns_q;
  reg  [ 1:0] guard_base_epoch_q;
  reg  [29:0] guard_base_ns_q;
  wire [29:0] guard_sum_ns;
  wire        guard_sum_carry;
  wire        guard_computing = need_change_q || need_restart_q || job_start || calc_busy ||
      calc_done || change_go_q || change_defer_q;
  wire        guard_busy = guard_computing || request || lag_restart || arm[GATE] ||
      guard_arm_q != 5'd0;

  jmm_tas_add_ns #(
      .STAGES(0)
  ) u_guard (
      .clk    (clk),
      .time_ns(tsu_time_ns),
      .offset (JMM_GATE_GUARD_NS[30:0]),
      .sum_ns (guard_sum_ns),
      .carry  (guard_sum_carry)
  );

  wire guard_set = step ? (tas_gate_running || tas_gate_pending || request) :
      ((request || lag_restart) && !guard_valid_q);
  wire guard_back = !step && (request || lag_restart) && guard_valid_q && guard_moved_q;
  wire guard_move = guard_valid_q && guard_arm_q[0] && !guard_computing && !step && !request &&
      !lag_restart;

  // A start two seconds or more after the previous cycle's cannot be read from the low bits of
  // its seconds, and it lies beyond every distance the fit check keeps, so the bound is dropped
  // instead. The difference is taken from registers, away from the time unit's fan-out.
  wire guard_far = arm_sec[GATE] - time_prev_sec_q > 48'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_valid_q <= 1'b0;
      guard_moved_q <= 1'b0;
      guard_arm_q   <= 5'd0;
    end else begin
      guard_arm_q <= {guard_arm_q[3:0], arm[GATE]};
      if (!csr_gate_enable) guard_valid_q <= 1'b0;
      else if (guard_set) guard_valid_q <= 1'b1;
      else if (!guard_busy || (guard_move && guard_far)) guard_valid_q <= 1'b0;
      if (guard_set || guard_back) guard_moved_q <= 1'b0;
      else if (guard_move) guard_moved_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (guard_set) begin
      guard_base_epoch_q <= tsu_time_sec[1:0] + {1'b0, guard_sum_carry};
      guard_base_ns_q    <= guard_sum_ns;
      guard_epoch_q      <= tsu_time_sec[1:0] + {1'b0, guard_sum_carry};
      guard_ns_q         <= guard_sum_ns;
    end else if (guard_back) begin
      guard_epoch_q <= guard_base_epoch_q;
      guard_ns_q    <= guard_base_ns_q;
    end else if (guard_move) begin
      guard_epoch_q <= arm_sec[GATE][1:0];
      guard_ns_q    <= arm_ns[GATE];
    end
  end

  // A close that the lookahead walker offers reaches the queue's distance four cycles later,
  // so the walker must have been ahead for that long before the queue is used.
  reg [2:0] look_ahead_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) look_ahead_q <= 3'b000;
    else look_ahead_q <= {look_ahead_q[1:0], walk_ahead[LOOK]};
  end

  // Holds of the new list that the hold walker has entered when the gate walker switches. A
  // start armed as the walkers enter a restart is read for the gate walker first, so with an
  // advance under a cycle the hold walker can take it a cycle after the gate walker, and has
  // then entered none.
  wire hold_entered = walk_enter[HOLD] && walk_op[HOLD] == JMM_GCL_OP_HOLD;
  wire gate_entered_hold = walk_enter[GATE] && walk_op[GATE] == JMM_GCL_OP_HOLD;
  wire hold_start_armed = (change_armed_q[HOLD] || restart_wait_q[HOLD]) && !walk_start[HOLD];
  wire [8:0] switch_holds = walk_start[HOLD] ? {8'd0, hold_entered} :
      hold_start_armed ? 9'd0 : start_holds_q + {8'd0, hold_entered};
  wire switch_gate_hold = walk_op[GATE] == JMM_GCL_OP_HOLD;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tas_gate_pending      <= 1'b0;
      tas_gate_running      <= 1'b0;
      tas_gate_restart      <= 1'b0;
      tas_gate_oper_bank    <= 1'b0;
      tas_gate_swap         <= 1'b0;
      tas_gate_change_error <= 1'b0;
      tas_gate_change_valid <= 1'b0;
      need_restart_q        <= 1'b0;
      need_change_q         <= 1'b0;
      job_is_change_q       <= 1'b0;
      change_is_request_q   <= 1'b0;
      change_defer_q        <= 1'b0;
      change_go_q           <= 1'b0;
      restart_known_q       <= 1'b0;
      restart_wait_q        <= 3'b000;
      change_wait_q         <= 3'b000;
      change_armed_q        <= 3'b000;
      pending_holds_q       <= 10'd0;
      start_holds_q         <= 9'd0;
      lag_busy_q            <= 1'b0;
      catching_q            <= 1'b1;
      clear_fit_q           <= 1'b1;
      job_start             <= 1'b0;
      calc_abort            <= 1'b0;
      park                  <= 3'b111;
      arm                   <= 3'b000;
      oper_len_q            <= JMM_GATE_LEN_RESET;
      oper_cycle_q          <= JMM_GATE_CYCLE_RESET;
    end else begin
      tas_gate_swap         <= 1'b0;
      tas_gate_change_error <= 1'b0;
      tas_gate_change_valid <= 1'b0;
      job_start             <= 1'b0;
      calc_abort            <= 1'b0;
      park                  <= 3'b000;
      arm                   <= 3'b000;
      clear_fit_q           <= 1'b0;

      // REQUEST
      if (request) begin
        tas_gate_pending    <= 1'b1;
        need_change_q       <= 1'b1;
        change_is_request_q <= 1'b1;
        request_epoch_q     <= tsu_time_sec[0];
        request_ns_q        <= tsu_time_ns;
      end

      // JOBS
      // A pending change is computed before a restart, so its time shows soon after a step. Both
      // are compared before anything is armed.
      if (!calc_busy && !job_start && !calc_done && !step) begin
        if (need_change_q && !request) begin
          job_start       <= 1'b1;
          job_is_change_q <= 1'b1;
          need_change_q   <= 1'b0;
        end else if (need_restart_q) begin
          job_start       <= 1'b1;
          job_is_change_q <= 1'b0;
          need_restart_q  <= 1'b0;
        end
      end

      // RESTART TIME
      if (calc_done && !job_is_change_q) begin
        restart_known_q       <= 1'b1;
        restart_sec_q         <= calc_sec;
        restart_ns_q          <= calc_ns;
        restart_hold_borrow_q <= calc_hold_borrow;
        restart_hold_early_q  <= calc_hold_early;
        restart_hold_ns_q     <= calc_hold_ns;
        restart_look_borrow_q <= calc_look_borrow;
        restart_look_early_q  <= calc_look_early;
        restart_look_ns_q     <= calc_look_ns;
        if (change_defer_q) begin
          change_defer_q <= 1'b0;
          change_go_q    <= 1'b1;
        end else if (!need_change_q) begin
          arm            <= 3'b111;
          restart_wait_q <= 3'b111;
          arm_bank[GATE] <= tas_gate_oper_bank;
          arm_bank[HOLD] <= tas_gate_oper_bank;
          arm_bank[LOOK] <= tas_gate_oper_bank;
          arm_change_q   <= 3'b000;
          for (i = 0; i < 3; i = i + 1) begin
            arm_len[i]   <= oper_len_q;
            arm_cycle[i] <= oper_cycle_q;
          end
        end
      end

      // CHANGE TIME
      // The error belongs to the request and was judged with its own time, so a recomputation
      // after a step reports it once and adds none.
      if (calc_done && job_is_change_q) begin
        tas_gate_change_valid <= 1'b1;
        tas_gate_change_sec   <= calc_sec;
        tas_gate_change_ns    <= calc_ns;
        tas_gate_change_error <= change_is_request_q && request_error;
        change_is_request_q   <= 1'b0;
        change_hold_borrow_q  <= calc_hold_borrow;
        change_hold_early_q   <= calc_hold_early;
        change_hold_ns_q      <= calc_hold_ns;
        change_look_borrow_q  <= calc_look_borrow;
        change_look_early_q   <= calc_look_early;
        change_look_ns_q      <= calc_look_ns;
        if (need_restart_q) change_defer_q <= 1'b1;
        else change_go_q <= 1'b1;
      end

      // ARM THE CHANGE
      if (change_go_q) begin
        change_go_q  <= 1'b0;
        arm_change_q <= 3'b111;
        for (i = 0; i < 3; i = i + 1) begin
          arm_bank[i]  <= !tas_gate_oper_bank;
          arm_len[i]   <= csr_gate_admin_len;
          arm_cycle[i] <= csr_gate_admin_cycle;
        end

        // With a restart still waiting, the earlier of the two goes first.
        if (restart_known_q && tas_gate_restart && !change_first) begin
          if (restart_wait_q == 3'b000) begin
            arm <= 3'b111;
            arm_bank[GATE] <= tas_gate_oper_bank;
            arm_bank[HOLD] <= tas_gate_oper_bank;
            arm_bank[LOOK] <= tas_gate_oper_bank;
            arm_change_q <= 3'b000;
            for (i = 0; i < 3; i = i + 1) begin
              arm_len[i]   <= oper_len_q;
              arm_cycle[i] <= oper_cycle_q;
            end
            restart_wait_q <= 3'b111;
            change_wait_q  <= 3'b111;
          end else begin
            arm            <= ~restart_still_wait;
            change_armed_q <= ~restart_still_wait;
            change_wait_q  <= restart_still_wait;
          end
        end else begin
          arm            <= 3'b111;
          change_armed_q <= 3'b111;
          restart_wait_q <= 3'b000;
          change_wait_q  <= 3'b000;
        end
      end

      // WALKERS ENTER THEIR START
      for (i = 0; i < 3; i = i + 1) begin
        if (walk_start[i]) begin
          if (change_armed_q[i]) change_armed_q[i] <= 1'b0;
          if (restart_wait_q[i]) begin
            restart_wait_q[i] <= 1'b0;
            if (change_wait_q[i]) begin
              change_wait_q[i]  <= 1'b0;
              change_armed_q[i] <= 1'b1;
              arm[i]            <= 1'b1;
              arm_bank[i]       <= !tas_gate_oper_bank;
              arm_len[i]        <= csr_gate_admin_len;
              arm_cycle[i]      <= csr_gate_admin_cycle;
              arm_change_q[i]   <= 1'b1;
            end
          end
        end
      end
      if (walk_start[GATE]) begin
        tas_gate_restart <= 1'b0;
      end

      // BANK SWAP
      if (gate_switch) begin
        tas_gate_swap      <= 1'b1;
        tas_gate_oper_bank <= !tas_gate_oper_bank;
        tas_gate_pending   <= 1'b0;
        tas_gate_running   <= 1'b1;
        restart_known_q    <= 1'b0;
        oper_len_q         <= csr_gate_admin_len;
        oper_cycle_q       <= csr_gate_admin_cycle;
        oper_base_sec_q    <= csr_gate_admin_base_sec;
        oper_base_ns_q     <= csr_gate_admin_base_ns;
      end

      // PENDING HOLDS
      // The count is the Set-And-Hold-MAC entries that the hold walker has entered less those
      // the gate walker has entered. Above zero, it is the number whose start the gate walker
      // has not reached. With an advance under a cycle both walkers can enter an entry in one
      // cycle, or the gate walker first when the hold walker's read waits behind its own, so
      // the count goes below zero until the hold walker has caught up.
      if (hold_entered && !gate_entered_hold) begin
        pending_holds_q <= pending_holds_q + 10'd1;
      end else if (!hold_entered && gate_entered_hold) begin
        pending_holds_q <= pending_holds_q - 10'd1;
      end

      // At a change or a restart for the lag the walkers may have left old entries behind, so
      // the count restarts from the holds the hold walker has entered since its own start.
      if (gate_switch || (walk_start[GATE] && lag_busy_q)) begin
        pending_holds_q <= {1'b0, switch_holds} - {9'd0, switch_gate_hold};
      end
      if (walk_start[HOLD]) begin
        start_holds_q <= {8'd0, hold_entered};
      end else if (hold_entered && start_holds_q != 9'h1FF) begin
        start_holds_q <= start_holds_q + 9'd1;
      end

      // LOOKAHEAD CATCHING UP
      if (walk_ahead[LOOK] && look_ahead_q == 3'b111) catching_q <= 1'b0;
      if (arm[LOOK] || park[LOOK] || look_behind_q) catching_q <= 1'b1;

      // LAG RESTART
      // The restart time is found as after a step, from the time the lag was seen.
      if (walk_start[GATE]) lag_busy_q <= 1'b0;
      if (lag_restart) begin
        lag_busy_q     <= 1'b1;
        need_restart_q <= 1'b1;
        step_epoch_q   <= tsu_time_sec[0];
        step_ns_q      <= tsu_time_ns;
      end

      // TIME STEP
      // The walkers stop at once and restart from times computed with the new time. A step in
      // the cycle of the gate walker's switch finds the new list running and no change pending.
      if (step) begin
        park                <= 3'b111;
        calc_abort          <= 1'b1;
        job_start           <= 1'b0;
        clear_fit_q         <= 1'b1;
        catching_q          <= 1'b1;
        pending_holds_q     <= 10'd0;
        lag_busy_q          <= 1'b0;
        restart_known_q     <= 1'b0;
        restart_wait_q      <= 3'b000;
        change_wait_q       <= 3'b000;
        change_armed_q      <= 3'b000;
        step_epoch_q        <= tsu_time_sec[0];
        step_ns_q           <= tsu_time_ns;
        request_epoch_q     <= tsu_time_sec[0];
        request_ns_q        <= tsu_time_ns;
        need_restart_q      <= tas_gate_running || gate_switch;
        tas_gate_restart    <= tas_gate_running || gate_switch;
        need_change_q       <= (tas_gate_pending && !gate_switch) || request;
        change_is_request_q <= change_is_request_q || request;
        change_go_q         <= 1'b0;
        change_defer_q      <= 1'b0;
        arm                 <= 3'b000;
        if (request) tas_gate_pending <= 1'b1;
      end

      // DISABLE
      if (!csr_gate_enable) begin
        park                <= 3'b111;
        arm                 <= 3'b000;
        calc_abort          <= 1'b1;
        job_start           <= 1'b0;
        clear_fit_q         <= 1'b1;
        catching_q          <= 1'b1;
        pending_holds_q     <= 10'd0;
        lag_busy_q          <= 1'b0;
        tas_gate_pending    <= 1'b0;
        tas_gate_running    <= 1'b0;
        tas_gate_restart    <= 1'b0;
        tas_gate_swap       <= 1'b0;
        need_restart_q      <= 1'b0;
        need_change_q       <= 1'b0;
        change_is_request_q <= 1'b0;
        change_go_q         <= 1'b0;
        change_defer_q      <= 1'b0;
        restart_known_q     <= 1'b0;
        restart_wait_q      <= 3'b000;
        change_wait_q       <= 3'b000;
        change_armed_q      <= 3'b000;
      end
    end
  end

  // JOB INPUTS
  assign job_epoch = job_is_change_q ? request_epoch_q : step_epoch_q;
  assign job_sec = (job_epoch == tsu_time_sec[0]) ? tsu_time_sec : tsu_time_sec - 48'd1;
  assign job_ns = job_is_change_q ? request_ns_q : step_ns_q;
  assign job_base_sec = job_is_change_q ? csr_gate_admin_base_sec : oper_base_sec_q;
  assign job_base_ns = job_is_change_q ? csr_gate_admin_base_ns : oper_base_ns_q;
  assign job_cycle = job_is_change_q ? csr_gate_admin_cycle : oper_cycle_q;

  // ARMED START TIMES
  // A walker takes its start in the cycle after the arm, straight from the register that holds
  // it, because neither is written in that cycle. A start just computed for a restart is taken
  // from the restart registers, which are written together with the arm. The hold and
  // lookahead starts keep their nanoseconds and a borrow from the seconds of the gate walker's
  // start. Each seconds less one is formed ahead of the select, to keep the decrement off the
  // path from it.
  wire [47:0] restart_sec_less = restart_sec_q - 48'd1;
  wire [47:0] change_sec_less = tas_gate_change_sec - 48'd1;
  wire [30:0] restart_shifted[0:2];
  wire [30:0] change_shifted[0:2];

  assign restart_shifted[GATE] = {1'b0, restart_ns_q};
  assign restart_shifted[HOLD] = {restart_hold_borrow_q, restart_hold_ns_q};
  assign restart_shifted[LOOK] = {restart_look_borrow_q, restart_look_ns_q};
  assign change_shifted[GATE]  = {1'b0, tas_gate_change_ns};
  assign change_shifted[HOLD]  = {change_hold_borrow_q, change_hold_ns_q};
  assign change_shifted[LOOK]  = {change_look_borrow_q, change_look_ns_q};

  // The gate walker's start lies at least the guard after time zero
  assign arm_early[GATE] = 1'b0;
  assign arm_early[HOLD] = arm_change_q[HOLD] ? change_hold_early_q : restart_hold_early_q;
  assign arm_early[LOOK] = arm_change_q[LOOK] ? change_look_early_q : restart_look_early_q;

  genvar a;
  generate
    for (a = 0; a < 3; a = a + 1) begin : g_arm_time
      wire [30:0] shifted = arm_change_q[a] ? change_shifted[a] : restart_shifted[a];
      wire [47:0] start_sec = arm_change_q[a] ? tas_gate_change_sec : restart_sec_q;
      wire [47:0] start_sec_less = arm_change_q[a] ? change_sec_less : restart_sec_less;
      assign arm_sec[a] = shifted[30] ? start_sec_less : start_sec;
      assign arm_ns[a]  = shifted[29:0];
    end
  endgenerate

  // REQUEST ERROR
  jmm_tas_judge u_judge (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .time_sec     (tsu_time_sec),
      .time_ns      (tsu_time_ns),
      .base_sec     (csr_gate_admin_base_sec),
      .base_ns      (csr_gate_admin_base_ns),
      .running      (tas_gate_running),
      .request_error(request_error)
  );

  // FIT DISTANCES
  jmm_tas_fit u_fit (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_sec        (tsu_time_sec),
      .time_ns         (tsu_time_ns),
      .time_prev_sec   (time_prev_sec_q),
      .look_close      (walk_close[LOOK]),
      .look_close_epoch(walk_close_epoch[LOOK]),
      .look_close_ns   (walk_close_ns[LOOK]),
      .look_close_far  (walk_close_far[LOOK]),
      .clear           (clear_fit_q),
      .catching        (catching_q),
      .gate_ev_valid   (walk_ev_valid[GATE]),
      .gate_ev_sec     (walk_ev_sec[GATE]),
      .gate_ev_ns      (walk_ev_ns[GATE]),
      .gate_active     (walk_active[GATE]),
      .guard_valid     (guard_valid_q),
      .guard_epoch     (guard_epoch_q),
      .guard_ns        (guard_ns_q),
      .look_start      (walk_start[LOOK]),
      .fit_none        (fit_none),
      .fit_dist        (fit_dist),
      .fit_min         (fit_min),
      .guard_on        (guard_on),
      .guard_dist_q    (guard_dist),
      .guard_min       (guard_min)
  );

  // OUTPUTS
  assign tas_gate_states = csr_gate_enable ? walk_gates[GATE] : 8'hFF;
  assign tas_gate_index = walk_index[GATE];
  // A hold entry just entered by the hold walker counts before the counter has taken it.
  assign gate_hold = csr_gate_enable && ((walk_active[GATE] && walk_hold[GATE]) ||
      (!pending_holds_q[9] && (pending_holds_q != 10'd0 || hold_entered)));

endmodule
