class jmm_bridge;
  virtual jmm_axis_if #(32) port[JMM_NUM_CLASSES];
  jmm_frame queue[JMM_NUM_CLASSES][$];
  jmm_model_tx model;

  bit abort_request;  // drop everything at once, used around a reset
  int sent[JMM_NUM_CLASSES];
  int busy[JMM_NUM_CLASSES];

  function new(jmm_model_tx model);
    this.model = model;
  endfunction

  function void push(jmm_frame f);
    queue[f.cls].push_back(f);
  endfunction

  function int pending();
    int total = 0;
    for (int k = 0; k < JMM_NUM_CLASSES; k++) total += queue[k].size() + busy[k];
    return total;
  endfunction

  function void flush();
    for (int k = 0; k < JMM_NUM_CLASSES; k++) queue[k].delete();
  endfunction

  // Idle levels, driven from time 0 so no beat is offered before the
  // driver threads start.
  function void idle_ports();
    for (int k = 0; k < JMM_NUM_CLASSES; k++) begin
      port[k].tvalid = 1'b0;
      port[k].tlast  = 1'b0;
      port[k].tkeep  = '0;
      port[k].tdata  = '0;
      port[k].tuser  = '0;
    end
  endfunction

  task start();
    for (int k = 0; k < JMM_NUM_CLASSES; k++) begin
      automatic int cls = k;
      fork
        drive_class(cls);
      join_none
    end
  endtask

  // IDLE PORT
  // Nonblocking writes go through the member array, not a local handle,
  // because one simulator sends them all to the last port otherwise.
  task automatic drive_class(int cls);
    forever begin
      jmm_frame f;
      while (abort_request || queue[cls].size() == 0 ||
             queue[cls][0].arrival_cycle > jmm_now() + 1) begin
        port[cls].tvalid <= 1'b0;
        port[cls].tlast  <= 1'b0;
        @(posedge port[cls].clk);
      end
      f = queue[cls].pop_front();
      busy[cls] = 1;
      send(cls, f);
      busy[cls] = 0;
    end
  endtask

  // ONE FRAME
  // Called right after a rising edge. Every beat is driven for the next edge
  // and the handshake is read at that edge.
  task automatic send(int cls, jmm_frame f);
    int nbeats = f.beats();
    if (nbeats == 0) nbeats = 1;
    for (int b = 0; b < nbeats; b++) begin
      logic [63:0] word = '0;
      logic [ 7:0] keep = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * b + lane < f.data.size()) begin
          word[8*lane+:8] = f.data[8*b+lane];
          keep[lane] = 1'b1;
        end
      end
      if (b == f.bad_keep_beat) keep = f.bad_keep;
      port[cls].tdata  <= word;
      port[cls].tkeep  <= keep;
      port[cls].tlast  <= (b == nbeats - 1);
      port[cls].tuser  <= (b == 0) ? {f.tag, 1'b0, f.ts_request, f.tuser_length[13:0]} : 32'h0;
      port[cls].tvalid <= 1'b1;
      if (b == 0) begin
        f.head_cycle = jmm_now() + 1;
        model.frame_presented(f);
      end

      do @(posedge port[cls].clk); while (!port[cls].tready && !abort_request);
      if (abort_request) begin
        port[cls].tvalid <= 1'b0;
        port[cls].tlast  <= 1'b0;
        return;
      end

      if (b == 0) begin
        f.accept_cycle = jmm_now();
        model.frame_accepted(f);
        if ($test$plusargs("DEBUG")) $display("%0d accept %s", jmm_now(), f.describe());
      end
      if (b == nbeats - 1) f.last_cycle = jmm_now();

      // Deliberate gap. It is an underrun only if the block was ready in
      // one of its cycles.
      if (b == f.gap_after_beat && b != nbeats - 1) begin
        port[cls].tvalid <= 1'b0;
        repeat (f.gap_cycles) begin
          @(posedge port[cls].clk);
          if (port[cls].tready === 1'b1 && f.underrun_beats < 0) f.underrun_beats = b + 1;
        end
      end
    end
    sent[cls]++;
  endtask
endclass
