// Assertions on class selection, the client streams and the gate outputs
module jmm_tas_chk #(
    parameter int HAS_GATE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] eg_tvalid,
    input logic [ 7:0] eg_tready,
    input logic [ 7:0] eg_tlast,
    input logic [ 7:0] csr_class_express,
    input logic [ 7:0] exp_eg_tready,
    input logic [ 7:0] pre_eg_tready,
    input logic [63:0] tas_exp_tdata,
    input logic [ 7:0] tas_exp_tkeep,
    input logic        tas_exp_tvalid,
    input logic        tas_exp_tlast,
    input logic [31:0] tas_exp_tuser,
    input logic        txm_exp_tready,
    input logic        txm_exp_start_ok,
    input logic        tas_exp_pending,
    input logic [63:0] tas_pre_tdata,
    input logic [ 7:0] tas_pre_tkeep,
    input logic        tas_pre_tvalid,
    input logic        tas_pre_tlast,
    input logic [31:0] tas_pre_tuser,
    input logic        txm_pre_tready,
    input logic        txm_pre_start_ok,
    input logic        tas_hold,
    input logic        csr_gate_enable,
    input logic [ 7:0] csr_gate_admin_states,
    input logic        tas_gate_pending,
    input logic        tas_gate_running,
    input logic        tas_gate_restart,
    input logic [ 7:0] tas_gate_states,
    input logic        tas_gate_oper_bank,
    input logic        tas_gate_swap,
    input logic        tas_gate_change_error,
    input logic        tas_gate_change_valid,
    input logic        tas_gcl_rd_en,
    input logic        tas_gcl_rd_bank
);

  `include "jmm_defs.vh"

  // SHADOW OWNERSHIP
  // The checker follows each client's frame from the taken beats alone.
  logic       exp_in_frame_q;
  logic [2:0] exp_owner_q;
  logic       pre_in_frame_q;
  logic [2:0] pre_owner_q;
  logic       exp_out_mid_q;
  logic       pre_out_mid_q;
  logic       exp_start_ok_q;
  logic       pre_start_ok_q;

  wire  [7:0] exp_take = eg_tvalid & exp_eg_tready;
  wire  [7:0] pre_take = eg_tvalid & pre_eg_tready;

  function automatic logic [2:0] class_of(input logic [7:0] onehot);
    class_of = 3'd0;
    for (int k = 0; k < JMM_NUM_CLASSES; k++) begin
      if (onehot[k]) class_of = 3'(k);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_in_frame_q <= 1'b0;
      exp_owner_q    <= 3'd0;
      pre_in_frame_q <= 1'b0;
      pre_owner_q    <= 3'd0;
      exp_out_mid_q  <= 1'b0;
      pre_out_mid_q  <= 1'b0;
      exp_start_ok_q <= 1'b0;
      pre_start_ok_q <= 1'b0;
    end else begin
      if (|exp_take) begin
        exp_in_frame_q <= !(|(exp_take & eg_tlast));
        exp_owner_q    <= class_of(exp_take);
      end
      if (|pre_take) begin
        pre_in_frame_q <= !(|(pre_take & eg_tlast));
        pre_owner_q    <= class_of(pre_take);
      end
      if (tas_exp_tvalid && txm_exp_tready) exp_out_mid_q <= !tas_exp_tlast;
      if (tas_pre_tvalid && txm_pre_tready) pre_out_mid_q <= !tas_pre_tlast;
      exp_start_ok_q <= txm_exp_start_ok;
      pre_start_ok_q <= txm_pre_start_ok;
    end
  end

  // TREADY ROUTING
  // A reset that begins without a falling edge takes effect at the first clock edge.
  logic reset_seen_q;
  always_ff @(posedge clk) reset_seen_q <= !rst_n;

  a_tready_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> eg_tready == 8'd0)
  else $error("class tready asserted in reset");

  a_tready_split :
  assert property (@(posedge clk) disable iff (!rst_n) eg_tready == (exp_eg_tready | pre_eg_tready))
  else $error("class tready is not routed from a client");

  a_exp_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(exp_eg_tready))
  else $error("express client ready to more than one class");

  a_pre_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pre_eg_tready))
  else $error("preemptable client ready to more than one class");

  a_clients_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (exp_eg_tready & pre_eg_tready) == 8'd0)
  else $error("one class ready to both clients");

  // SELECTION HELD UNTIL TLAST
  a_exp_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    exp_in_frame_q |-> (exp_eg_tready & ~(8'd1 << exp_owner_q)) == 8'd0)
  else $error("express client left its class before tlast");

  a_pre_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_in_frame_q |-> (pre_eg_tready & ~(8'd1 << pre_owner_q)) == 8'd0)
  else $error("preemptable client left its class before tlast");

  a_owner_not_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
    exp_in_frame_q && pre_in_frame_q |-> exp_owner_q != pre_owner_q)
  else $error("one class streams on both clients");

  // CLIENT STREAM RULES
  a_exp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tas_exp_tvalid && !txm_exp_tready |=> tas_exp_tvalid &&
      $stable(
      {tas_exp_tdata, tas_exp_tkeep, tas_exp_tlast, tas_exp_tuser}
  ))
  else $error("express stream changed while stalled");

  a_pre_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tas_pre_tvalid && !txm_pre_tready |=> tas_pre_tvalid &&
      $stable(
      {tas_pre_tdata, tas_pre_tkeep, tas_pre_tlast, tas_pre_tuser}
  ))
  else $error("preemptable stream changed while stalled");

  // The unit must not create unknowns from known inputs.
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        eg_tvalid,
        txm_exp_tready,
        txm_exp_start_ok,
        txm_pre_tready,
        txm_pre_start_ok,
        csr_class_express
      }
  ))
  else $error("class valid, client ready, start permission or class map unknown");

  a_exp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        eg_tvalid,
        txm_exp_tready,
        txm_exp_start_ok,
        txm_pre_tready,
        txm_pre_start_ok,
        csr_class_express
      }
  ) |-> !$isunknown(
      {tas_exp_tvalid, eg_tready, tas_exp_pending, tas_hold}
  ))
  else $error("express control unknown");

  a_exp_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) tas_exp_tvalid |-> !$isunknown(
      {tas_exp_tlast, tas_exp_tkeep}
  ))
  else $error("express beat control unknown");

  a_pre_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tas_pre_tvalid))
  else $error("preemptable valid unknown");

  a_pre_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) tas_pre_tvalid |-> !$isunknown(
      {tas_pre_tlast, tas_pre_tkeep}
  ))
  else $error("preemptable beat control unknown");

  // START PERMISSION
  // A first beat appears only one cycle after the merge allowed a start.
  a_exp_first_after_start_ok :
  assert property (@(posedge clk) disable iff (!rst_n) tas_exp_tvalid && !exp_out_mid_q && !$past(
      tas_exp_tvalid && !txm_exp_tready
  ) |-> exp_start_ok_q)
  else $error("express first beat presented without start permission");

  a_pre_first_after_start_ok :
  assert property (@(posedge clk) disable iff (!rst_n) tas_pre_tvalid && !pre_out_mid_q && !$past(
      tas_pre_tvalid && !txm_pre_tready
  ) |-> pre_start_ok_q)
  else $error("preemptable first beat presented without start permission");

  // EXPRESS WAITING
  // Pending needs a first beat valid at an express class whose gate was open, an express first
  // beat taken in this cycle, or one taken and not yet passed to the merge. A class in the middle
  // of a frame on either client shows no first beat.
  wire [7:0] exp_mid = exp_in_frame_q ? 8'd1 << exp_owner_q : 8'd0;
  wire [7:0] pre_mid = pre_in_frame_q ? 8'd1 << pre_owner_q : 8'd0;
  wire [7:0] first_valid = eg_tvalid & ~exp_mid & ~pre_mid;

  a_pending_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    tas_exp_pending |-> (|(first_valid & csr_class_express & $past(
      tas_gate_states
  ))) || ((|exp_take) && !exp_in_frame_q) || (tas_exp_tvalid && !exp_out_mid_q))
  else $error("express pending without an express frame");

  a_pending_first_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|exp_take) && !exp_in_frame_q |-> tas_exp_pending)
  else $error("express first beat taken without pending");

  a_pending_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    tas_exp_tvalid && !exp_out_mid_q |-> tas_exp_pending)
  else $error("express first beat waiting without pending");

  // Outside a frame the express client is ready only to take a first beat that is at its port.
  a_exp_first_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !exp_in_frame_q && (|exp_eg_tready) |-> (|(exp_eg_tready & eg_tvalid)))
  else $error("express client ready outside a frame to a class without a beat");

  // A new frame starts only from a class whose gate was open when it was judged, at most two
  // cycles before the take.
  logic [7:0] states_q1;
  logic [7:0] states_q2;
  always_ff @(posedge clk) begin
    states_q1 <= tas_gate_states;
    states_q2 <= states_q1;
  end
  wire [7:0] recent_open = tas_gate_states | states_q1 | states_q2;

  a_exp_start_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|exp_take) && !exp_in_frame_q |-> (exp_take & ~recent_open) == 8'd0)
  else $error("express frame started from a class whose gate was closed");

  a_pre_start_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|pre_take) && !pre_in_frame_q |-> (pre_take & ~recent_open) == 8'd0)
  else $error("preemptable frame started from a class whose gate was closed");

  // The client of a frame is the one its class was mapped to when it was selected, the cycle
  // before its first beat is taken.
  a_exp_start_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|exp_take) && !exp_in_frame_q |-> (exp_take & ~$past(csr_class_express)) == 8'd0)
  else $error("express frame started from a class mapped preemptable at selection");

  a_pre_start_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|pre_take) && !pre_in_frame_q |-> (pre_take & $past(csr_class_express)) == 8'd0)
  else $error("preemptable frame started from a class mapped express at selection");

  a_two_classes_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(eg_tready) <= 2)
  else $error("more than two classes ready");

  // GATE OUTPUTS
  a_disabled_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_gate_enable |-> tas_gate_states == 8'hFF && !tas_hold)
  else $error("gate closed or hold asserted while the gate is disabled");

  a_disabled_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_gate_enable && $past(
      !csr_gate_enable
  ) && $past(
      !csr_gate_enable, 2
  ) |-> !tas_gcl_rd_en)
  else $error("list read while the gate is disabled");

  a_idle_admin_states :
  assert property (@(posedge clk) disable iff (!rst_n) csr_gate_enable && $past(
      csr_gate_enable
  ) && !tas_gate_running && !tas_gate_pending |-> tas_gate_states == csr_gate_admin_states)
  else $error("gate states other than the admin states before the first list");

  a_restart_admin_states :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tas_gate_restart
  ) && csr_gate_enable |-> tas_gate_states == csr_gate_admin_states)
  else $error("gate states other than the admin states after a time step");

  a_swap_toggles :
  assert property (@(posedge clk) disable iff (!rst_n)
    tas_gate_swap |-> tas_gate_oper_bank != $past(
      tas_gate_oper_bank
  ) && $past(
      tas_gate_pending
  ) && !tas_gate_pending && tas_gate_running)
  else $error("bank swap without a pending change or without a toggle");

  a_bank_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tas_gate_swap |-> tas_gate_oper_bank == $past(
      tas_gate_oper_bank
  ))
  else $error("operational bank changed without a swap");

  a_pending_clears :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tas_gate_pending
  ) |-> tas_gate_swap || !$past(
      csr_gate_enable
  ))
  else $error("pending cleared without a swap or a disable");

  a_error_with_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    tas_gate_change_error |-> tas_gate_change_valid)
  else $error("change error without a change time");

  // Settled reads go to the operational bank unless a change is pending.
  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) tas_gcl_rd_en && !tas_gate_pending && !$past(
      tas_gate_pending
  ) && !$past(
      tas_gate_pending, 2
  ) && $past(
      csr_gate_enable
  ) && $past(
      csr_gate_enable, 2
  ) |-> tas_gcl_rd_bank == tas_gate_oper_bank)
  else $error("list read from the admin bank without a pending change");

  if (HAS_GATE == 0) begin : g_no_gate
    a_no_gate_build :
    assert property (@(posedge clk) disable iff (!rst_n)
      tas_gate_states == 8'hFF && !tas_hold && !tas_gcl_rd_en && !tas_gate_pending)
    else $error("gate output active in a build without the gate");
  end

endmodule

// Assertions on the walkers, the read arbiter and the hold count
module jmm_tas_gate_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] rd_req,
    input logic [ 2:0] rd_grant,
    input logic [ 2:0] rd_valid,
    input logic        tas_gcl_rd_en,
    input logic        csr_gcl_claim,
    input logic [ 2:0] walk_start,
    input logic [ 2:0] walk_active,
    input logic [ 2:0] walk_enter,
    input logic [ 1:0] walk_op         [0:2],
    input logic [ 2:0] walk_hold,
    input logic        gate_hold,
    input logic [ 2:0] change_armed_q,
    input logic [ 2:0] restart_wait_q,
    input logic [ 2:0] change_wait_q,
    input logic        gate_switch,
    input logic [ 9:0] pending_holds_q,
    input logic        tas_gate_pending,
    input logic        csr_gate_enable,
    input logic [47:0] tsu_time_sec,
    input logic [29:0] tsu_time_ns,
    input logic        tsu_time_step,
    input logic [47:0] walk_ev_sec     [0:2],
    input logic [29:0] walk_ev_ns      [0:2],
    input logic [ 2:0] walk_ev_early,
    input logic [ 2:0] walk_ev_valid,
    input logic        catching_q,

    // START TIME COMPUTATION
    input logic        request,
    input logic        step,
    input logic        need_change_q,
    input logic        change_defer_q,
    input logic        change_go_q,
    input logic        tas_gate_change_valid,
    input logic        lag_restart,
    input logic        job_start,
    input logic        job_is_change_q,
    input logic [47:0] job_sec,
    input logic [29:0] job_ns,
    input logic [ 7:0] csr_gate_hold_advance,
    input logic [47:0] csr_gate_admin_base_sec,
    input logic [29:0] csr_gate_admin_base_ns,
    input logic        calc_busy,
    input logic        calc_done,

    // SOURCES OF THE ARMED START TIMES
    input logic [ 2:0] arm,
    input logic [ 2:0] arm_change_q,
    input logic [47:0] arm_sec         [0:2],
    input logic [29:0] arm_ns          [0:2],
    input logic        guard_set,
    input logic        guard_valid_q,
    input logic        guard_moved_q,
    input logic [47:0] calc_sec,
    input logic [29:0] calc_ns,
    input logic        calc_hold_borrow,
    input logic [29:0] calc_hold_ns,
    input logic        calc_look_borrow,
    input logic [29:0] calc_look_ns,
    input logic [47:0] restart_sec_q,
    input logic [29:0] restart_ns_q,
    input logic        restart_hold_borrow_q,
    input logic [29:0] restart_hold_ns_q,
    input logic        restart_look_borrow_q,
    input logic [29:0] restart_look_ns_q,
    input logic [47:0] tas_gate_change_sec,
    input logic [29:0] tas_gate_change_ns,
    input logic        change_hold_borrow_q,
    input logic [29:0] change_hold_ns_q,
    input logic        change_look_borrow_q,
    input logic [29:0] change_look_ns_q
);

  `include "jmm_defs.vh"

  localparam int GATE = 0;
  localparam int HOLD = 1;
  localparam int LOOK = 2;

  // READ PORT
  a_claim_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) csr_gcl_claim |-> rd_grant == 3'b000)
  else $error("walker read granted in an APB claim cycle");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant))
  else $error("more than one walker granted the list port");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant & ~rd_req) == 3'b000)
  else $error("grant without a request");

  a_gate_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req[GATE] && !csr_gcl_claim |-> rd_grant[GATE])
  else $error("gate walker's read not granted first");

  a_read_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_grant |=> tas_gcl_rd_en)
  else $error("granted read not issued");

  a_data_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) tas_gcl_rd_en |=> $onehot(rd_valid))
  else $error("read data not returned to one walker");

  // WALKER ORDER
  // The hold and lookahead walkers take a change no later than the gate walker.
  a_gate_switches_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    gate_switch |-> (!change_armed_q[HOLD] || walk_start[HOLD]) &&
      (!change_armed_q[LOOK] || walk_start[LOOK]))
  else $error("gate walker switched before the hold or lookahead walker");

  a_switch_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) gate_switch |-> tas_gate_pending)
  else $error("gate walker switched without a pending change");

  // CHANGE AND RESTART BOOKKEEPING
  // A walker is left to take the change at its restart only while that restart is still ahead
  // of it, or the change is never armed there.
  a_change_waits_restart :
  assert property (@(posedge clk) disable iff (!rst_n) (change_wait_q & ~restart_wait_q) == 3'b000)
  else $error("walker waits for the change with no restart ahead");

  a_change_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    need_change_q || change_defer_q || change_go_q |-> tas_gate_pending)
  else $error("change time computed or armed with no change pending");

  // SWITCH WINDOW
  // Once the change time is known and no step or disable has come since, the gate walker
  // switches in one of the cycles c_e + 1 to c_e + 4, c_e the first cycle at or after it.
  // A change that waits for a restart is armed only as the gate walker enters the restart,
  // and when that is less than 9 cycles before c_e the walker still has to fetch the new
  // list's entry 0. Such a switch is held to 16 cycles after the arm instead.
  logic        change_known_q;
  logic [77:0] change_time_q;
  logic        change_due_q;
  logic [ 2:0] change_age_q;  // cycles since c_e
  logic [ 4:0] change_arm_age_q;  // cycles since the gate walker was armed with a change

  wire change_reached = change_known_q && {tsu_time_sec, tsu_time_ns} >= change_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_known_q <= 1'b0;
      change_due_q   <= 1'b0;
      change_age_q   <= 3'd0;
    end else if (tsu_time_step || !csr_gate_enable || gate_switch) begin
      change_known_q <= 1'b0;
      change_due_q   <= 1'b0;
    end else if (tas_gate_change_valid) begin
      change_known_q <= 1'b1;
      change_time_q  <= {tas_gate_change_sec, tas_gate_change_ns};
      change_due_q   <= 1'b0;
    end else if (change_reached && !change_due_q) begin
      change_due_q <= 1'b1;
      change_age_q <= 3'd1;
    end else if (change_due_q && change_age_q != 3'd7) begin
      change_age_q <= change_age_q + 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) change_arm_age_q <= 5'd31;
    else if (arm[GATE] && arm_change_q[GATE]) change_arm_age_q <= 5'd0;
    else if (change_arm_age_q != 5'd31) change_arm_age_q <= change_arm_age_q + 5'd1;
  end

  wire settled_change = csr_gate_enable && !tsu_time_step;

  a_switch_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    gate_switch && change_known_q |-> change_due_q)
  else $error("gate walker switched before its change time");

  a_switch_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    change_due_q && change_age_q == 3'd4 && change_arm_age_q > 5'd12 && settled_change |->
      gate_switch)
  else $error("change time %0d.%09d passed 4 cycles ago and the gate walker has not switched",
              change_time_q[77:30], change_time_q[29:0]);

  a_switch_after_late_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    change_due_q && change_arm_age_q == 5'd16 && settled_change |-> gate_switch)
  else $error("gate walker not switched 16 cycles after its arm, change time %0d.%09d passed",
              change_time_q[77:30], change_time_q[29:0]);

  a_disabled_parked :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_gate_enable |=> walk_active == 3'b000)
  else $error("walker active after the gate was disabled");

  // WALKER LAG
  // With no change pending, a gate or hold walker 8192 ns behind the time has its list restarted
  // within the guard plus one cycle time, which is below 8192 ns for any list that lags that far.
  localparam longint LAG_LIMIT = 20_000;

  // The time unit moves the time a cycle before it flags the step, and the step stops the walkers
  // a cycle later, so each lag is judged a cycle late and dropped when a step is that near.
  logic   [1:0] step_seen_q;
  logic   [1:0] lag_check_q;
  longint       lag_q       [0:1];

  // An event before time zero has seconds of all ones, read as -1.
  function automatic longint lag_of(int w);
    longint event_sec = walk_ev_early[w] ? -1 : longint'(walk_ev_sec[w]);
    return (longint'(tsu_time_sec) - event_sec) * 1_000_000_000 + longint'(tsu_time_ns) -
        longint'(walk_ev_ns[w]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen_q <= 2'b00;
      lag_check_q <= 2'b00;
    end else begin
      step_seen_q <= {step_seen_q[0], tsu_time_step};
      for (int w = GATE; w <= HOLD; w++) begin
        lag_check_q[w] <= walk_active[w] && walk_ev_valid[w] && !tas_gate_pending;
        lag_q[w]       <= lag_of(w);
      end
    end
  end

  wire settled = !tsu_time_step && step_seen_q == 2'b00;

  a_gate_lag_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    lag_check_q[GATE] && settled |-> lag_q[GATE] <= LAG_LIMIT)
  else $error("gate walker %0d ns behind the time", lag_q[GATE]);

  a_hold_lag_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    lag_check_q[HOLD] && settled |-> lag_q[HOLD] <= LAG_LIMIT)
  else $error("hold walker %0d ns behind the time", lag_q[HOLD]);

  // LOOKAHEAD LAG
  // The lookahead walker is restarted at the same bound. While it enters an entry a cycle or
  // more late, the fit check must take the conservative close, from two cycles on.
  logic   look_check_q;
  logic   look_late_q;
  longint look_lag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_check_q <= 1'b0;
      look_late_q  <= 1'b0;
    end else begin
      look_check_q <= walk_active[LOOK] && walk_ev_valid[LOOK] && !tas_gate_pending;
      look_late_q  <= walk_active[LOOK] && walk_ev_valid[LOOK] && lag_of(LOOK) >= 3;
      look_lag_q   <= lag_of(LOOK);
    end
  end

  a_look_lag_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_check_q && settled |-> look_lag_q <= LAG_LIMIT)
  else $error("lookahead walker %0d ns behind the time", look_lag_q);

  a_look_late_cautious :
  assert property (@(posedge clk) disable iff (!rst_n) look_late_q && settled |=> catching_q)
  else $error("fit check took queued closes while the lookahead walker was late");

  // HOLD COUNT
  // The count goes below zero only while the gate walker is a few entries ahead.
  a_pending_holds_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    $signed(pending_holds_q) <= 10'sd256 && $signed(pending_holds_q) >= -10'sd64)
  else $error("pending hold count %0d out of range", $signed(pending_holds_q));

  // The checker keeps its own count by start times. A Set-And-Hold-MAC entry that the hold walker
  // enters is pending until the gate walker enters an entry that starts at or after it, and one
  // whose start the gate walker has already passed is not counted. The hold walker's events lie
  // HOLD_ADVANCE before the entry start. A time step or a disable clears the count.
  function automatic logic [78:0] start_key(logic early, logic [47:0] sec, logic [29:0] ns,
                                            logic [7:0] advance);
    logic [30:0] sum = {1'b0, ns} + {23'd0, advance};
    logic [47:0] sec_out = sec;
    logic early_out = early;
    if (sum >= 31'd1_000_000_000) begin
      sum = sum - 31'd1_000_000_000;
      sec_out = sec + 48'd1;
      if (early && sec == '1) early_out = 1'b0;
    end
    return {!early_out, sec_out, sum[29:0]};
  endfunction

  logic [78:0] event_key_q     [0:2];  // start of the entry each walker waited for a cycle ago
  logic [78:0] shadow_holds    [$];
  logic        gate_reached_valid;
  logic [78:0] gate_reached;  // start of the last entry the gate walker entered

  always @(posedge clk) begin
    for (int w = GATE; w <= LOOK; w++)
    event_key_q[w] <= start_key(walk_ev_early[w], walk_ev_sec[w], walk_ev_ns[w],
                                w == HOLD ? csr_gate_hold_advance : 8'd0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_holds.delete();
      gate_reached_valid = 1'b0;
    end else begin
      automatic logic hold_in = walk_enter[HOLD] && walk_op[HOLD] == JMM_GCL_OP_HOLD;
      automatic logic gate_in = walk_enter[GATE];
      automatic int count = 0;

      // entries of this cycle
      if (gate_in) begin
        while (shadow_holds.size() != 0 && shadow_holds[0] <= event_key_q[GATE])
        void'(shadow_holds.pop_front());
        gate_reached_valid = 1'b1;
        gate_reached = event_key_q[GATE];
      end
      if (hold_in && !(gate_reached_valid && event_key_q[HOLD] <= gate_reached))
        shadow_holds.push_back(event_key_q[HOLD]);
      count = shadow_holds.size();

      a_hold_pending :
      assert (!csr_gate_enable ||
              gate_hold == ((walk_active[GATE] && walk_hold[GATE]) || count != 0))
      else
        $error(
            "hold %0d with %0d Set-And-Hold-MAC entries pending and gate walker hold bit %0d",
            gate_hold,
            count,
            walk_active[GATE] && walk_hold[GATE]
        );

      if (step || !csr_gate_enable) begin
        shadow_holds.delete();
        gate_reached_valid = 1'b0;
      end
    end
  end

  // JOB TIMES
  // The request and step times keep one bit of their seconds. The checker keeps them whole, and
  // a job that is not stopped in the cycle it starts must get them back.
  logic [77:0] request_time_q;
  logic [77:0] step_time_q;
  always_ff @(posedge clk) begin
    if (request || step) request_time_q <= {tsu_time_sec, tsu_time_ns};
    if (lag_restart || step) step_time_q <= {tsu_time_sec, tsu_time_ns};
  end

  a_job_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start && csr_gate_enable && !tsu_time_step |->
      {job_sec, job_ns} == (job_is_change_q ? request_time_q : step_time_q))
  else $error("change unit given %0d.%09d, not the time of its request or step", job_sec, job_ns);

  // The hold advance is read while the unit runs, so it must hold still.
  a_job_advance_held :
  assert property (@(posedge clk) disable iff (!rst_n) calc_busy && csr_gate_enable && $past(
      csr_gate_enable
  ) |-> $stable(
      csr_gate_hold_advance
  ))
  else $error("hold advance changed while the start time was computed");

  // The request judge compares the base with the request time as the request comes and reads
  // the base nanoseconds three cycles on, so the base must hold still in between.
  a_judge_base_held :
  assert property (@(posedge clk) disable iff (!rst_n) csr_gate_enable && ($past(
      request
  ) || $past(
      request, 2
  ) || $past(
      request, 3
  )) |-> $stable(
      {csr_gate_admin_base_sec, csr_gate_admin_base_ns}
  ))
  else $error("administrative base changed while a request was judged");

  // ARMED START TIMES
  // A walker takes its start in the cycle after the arm from the register that holds it. That
  // register must hold what it held when the arm was decided, or for a restart just computed,
  // what the change unit gave.
  logic calc_done_q;
  always_ff @(posedge clk) calc_done_q <= calc_done;

  wire take_restart = |(arm & ~arm_change_q);
  wire take_change = |(arm & arm_change_q);
  wire [185:0] restart_start = {
    restart_sec_q,
    restart_ns_q,
    restart_hold_borrow_q,
    restart_hold_ns_q,
    restart_look_borrow_q,
    restart_look_ns_q
  };
  wire [185:0] calc_start = {
    calc_sec, calc_ns, calc_hold_borrow, calc_hold_ns, calc_look_borrow, calc_look_ns
  };

  a_arm_restart_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_restart |-> (calc_done_q ? restart_start == $past(
      calc_start
  ) : $stable(
      restart_start
  )))
  else $error("restart time changed before a walker took it");

  a_arm_change_held :
  assert property (@(posedge clk) disable iff (!rst_n) take_change |-> $stable(
      {
        tas_gate_change_sec,
        tas_gate_change_ns,
        change_hold_borrow_q,
        change_hold_ns_q,
        change_look_borrow_q,
        change_look_ns_q
      }
  ))
  else $error("change time changed before a walker took it");

  // GUARD BOUND
  // The fit check takes the request, step or lag time plus the guard as a close while a list
  // start is computed, so no start armed meanwhile may come earlier.
  logic [77:0] guard_base_q;
  always_ff @(posedge clk) begin
    if (guard_set) guard_base_q <= {tsu_time_sec, tsu_time_ns};
  end

  function automatic longint whole_ns(input logic [47:0] sec, input logic [29:0] ns);
    return longint'(sec) * 1_000_000_000 + longint'(ns);
  endfunction

  a_guard_not_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm[GATE] && guard_valid_q && csr_gate_enable |->
      whole_ns(arm_sec[GATE], arm_ns[GATE]) >=
      whole_ns(guard_base_q[77:30], guard_base_q[29:0]) + JMM_GATE_GUARD_NS)
  else $error("gate walker armed with a start before the guard bound");

  // The bound moves to the armed start only once nothing is computed, so every job runs under
  // the request, step or lag time plus the guard.
  a_guard_during_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_busy && csr_gate_enable && !tsu_time_step |-> guard_valid_q && !guard_moved_q)
  else $error("start time computed without the guard bound of its request, step or lag");

endmodule

// Assertions on the times a walker keeps with one bit of their seconds
module jmm_tas_walker_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] phase_q,
    input logic        pipe_current_q,
    input logic        start_q,
    input logic        hit,
    input logic [47:0] walk_ev_sec,
    input logic [29:0] walk_ev_ns,
    input logic [47:0] cand_sec,
    input logic [29:0] cand_ns_q,
    input logic        pipe_cend_epoch_q,
    input logic [29:0] pipe_cend_ns_q,
    input logic        known_valid,
    input logic        known_cend_epoch,
    input logic [29:0] known_cend_ns,
    input logic        cend_epoch_q,
    input logic [29:0] cend_ns_q,
    input logic        after_valid_q,
    input logic [ 1:0] after_kind_q,
    input logic [47:0] known_sec,
    input logic [29:0] known_ns,
    input logic        walk_ev_valid,
    input logic        walk_ev_early,
    input logic        sw_valid_q,
    input logic        sw_early_q,
    input logic [47:0] sw_sec_q
);

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_WRAP = 3'd2;
  localparam logic [2:0] PH_SWITCH = 3'd4;
  localparam logic [1:0] NEXT_START = 2'd2;

  // The seconds of a time kept with its low bit, read against the next event
  function automatic logic [47:0] near_sec(input logic epoch);
    return (epoch != walk_ev_sec[0]) ? walk_ev_sec + 48'd1 : walk_ev_sec;
  endfunction

  // The end of an entry is worked out from the next event, which must not move meanwhile.
  a_base_held :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q != PH_IDLE |-> $stable(
      {walk_ev_sec, walk_ev_ns}
  ))
  else $error("next event moved while the end of its entry was worked out");

  // END OF THE CYCLE IN FORCE
  // Kept whole here from the cycle it is written, and compared where the walker reads it back.
  logic [77:0] cend_whole_q;
  always_ff @(posedge clk) begin
    if (phase_q == PH_SWITCH && pipe_current_q) begin
      cend_whole_q <= {near_sec(pipe_cend_epoch_q), pipe_cend_ns_q};
    end else if (hit && known_valid) begin
      cend_whole_q <= {near_sec(known_cend_epoch), known_cend_ns};
    end
  end

  a_cend_near :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == PH_WRAP && !start_q |-> {near_sec(
      cend_epoch_q
  ), cend_ns_q} == cend_whole_q)
  else $error("cycle end no longer within a second after the next event");

  // EVENT AFTER THE NEXT
  logic [77:0] after_whole_q;
  always_ff @(posedge clk) begin
    if (phase_q == PH_SWITCH && !pipe_current_q) after_whole_q <= {cand_sec, cand_ns_q};
  end

  a_after_near :
  assert property (@(posedge clk) disable iff (!rst_n)
    hit && after_valid_q && after_kind_q != NEXT_START |-> {known_sec, known_ns} == after_whole_q)
  else $error("event after the next no longer within a second after the next event");

  // START BEFORE TIME ZERO
  // Such a time keeps seconds of all ones, which its flag orders before every time.
  a_early_event_sec :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_ev_valid && walk_ev_early |-> walk_ev_sec == '1)
  else $error("event before time zero with seconds %0d", walk_ev_sec);

  a_early_start_sec :
  assert property (@(posedge clk) disable iff (!rst_n)
    sw_valid_q && sw_early_q |-> sw_sec_q == '1)
  else $error("start before time zero with seconds %0d", sw_sec_q);

endmodule

// FORMAL PROPERTIES
// The queue of a class selector passes every beat taken at a class port to
// its MAC client once, in the order taken. The proof states the same with a
// followed beat.
module jmm_tas_client_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [511:0] eg_tdata,
    input logic [ 63:0] eg_tkeep,
    input logic [  7:0] eg_tvalid,
    input logic [  7:0] eg_tlast,
    input logic [255:0] eg_tuser,
    input logic [  7:0] sel_tready,
    input logic [ 63:0] out_tdata,
    input logic [  7:0] out_tkeep,
    input logic         out_tvalid,
    input logic         out_tlast,
    input logic [ 31:0] out_tuser,
    input logic         out_gap,
    input logic         out_tready
);

  localparam int BEAT_W = 1 + 64 + 8 + 1 + 32;
  localparam int DEPTH = 4;

  logic [BEAT_W-1:0] beats       [$];
  int                taken_count;
  logic [BEAT_W-1:0] taken_beat;
  int                model_held;
  logic [BEAT_W-1:0] model_head;

  // A ready cycle without a beat after the first beat of a frame is a gap, and
  // the next beat taken carries it.
  logic              port_in_frame_q;
  logic              port_gap_q;
  logic              taken_last;
  wire               port_gap = port_in_frame_q && (sel_tready & ~eg_tvalid) != 8'd0;

  always_comb begin
    taken_count = 0;
    taken_beat  = '0;
    taken_last  = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (eg_tvalid[k] && sel_tready[k]) begin
        taken_count++;
        taken_last = eg_tlast[k];
        taken_beat = {
          port_gap_q, eg_tuser[32*k+:32], eg_tlast[k], eg_tkeep[8*k+:8], eg_tdata[64*k+:64]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats.delete();
      model_held      <= 0;
      model_head      <= '0;
      port_in_frame_q <= 1'b0;
      port_gap_q      <= 1'b0;
    end else begin
      if (out_tvalid && out_tready && beats.size() != 0) void'(beats.pop_front());
      if (taken_count != 0) beats.push_back(taken_beat);
      model_held <= beats.size();
      model_head <= beats.size() != 0 ? beats[0] : '0;
      if (taken_count != 0) port_in_frame_q <= !taken_last;
      if (taken_count != 0) port_gap_q <= 1'b0;
      else if (port_gap) port_gap_q <= 1'b1;
    end
  end

  a_queue_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count <= 1)
  else $error("beats taken from two classes in one cycle");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) model_held <= DEPTH)
  else $error("selector queue holds more beats than its depth");

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid == (model_held != 0))
  else $error("selector queue valid differs from the beats held");

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid |-> {out_tuser, out_tlast, out_tkeep, out_tdata} == model_head[BEAT_W-2:0])
  else $error("selector queue head is not the oldest beat taken");

  a_queue_gap :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> out_gap == model_head[BEAT_W-1])
  else $error("class port gap not marked on the next beat, or marked without a gap");

endmodule
