// MODEL EVENT
// Applied in cycle order, and within a cycle by kind, port A ahead of B. A
// frame sent on host receive comes ahead of the port events of its cycle, so
// a buffer decision in that cycle knows it.
class jmm_frer_event;
  typedef enum int {
    EV_REG,
    EV_PORT_UP,
    EV_HTX,
    EV_HRX_DONE,
    EV_HRX_PRESENT,
    EV_RX_START,
    EV_RX_ID,
    EV_RX_END,
    EV_TICK
  } kind_e;

  kind_e kind;
  longint cycle;
  longint complete;  // register write: edge that completed the access
  int port;
  jmm_frer_frame frame;
  bit [11:0] addr;
  bit [31:0] data;

  function longint rank();
    return cycle * 32 + int'(kind) * 2 + port;
  endfunction
endclass

// STREAM TABLE ENTRY
class jmm_frer_sid_entry;
  bit valid;
  bit transmit;
  bit receive;
  bit source_key;
  bit untagged;
  bit [1:0] mask;
  bit [11:0] vid;
  bit [47:0] address;
  bit [1:0] version;

  function jmm_frer_sid_entry copy();
    jmm_frer_sid_entry c = new();
    c.valid = valid;
    c.transmit = transmit;
    c.receive = receive;
    c.source_key = source_key;
    c.untagged = untagged;
    c.mask = mask;
    c.vid = vid;
    c.address = address;
    c.version = version;
    return c;
  endfunction

  function bit [31:0] ctrl();
    bit [31:0] value = 0;
    value[SID_VALID_BIT] = valid;
    value[SID_TRANSMIT_BIT] = transmit;
    value[SID_RECEIVE_BIT] = receive;
    value[SID_KEY_BIT] = source_key;
    value[SID_UNTAGGED_BIT] = untagged;
    value[SID_MASK_LSB+:2] = mask;
    value[SID_VID_LSB+:12] = vid;
    return value;
  endfunction

  function void set(bit [31:0] ctrl_value, bit [47:0] address_value);
    valid = ctrl_value[SID_VALID_BIT];
    transmit = ctrl_value[SID_TRANSMIT_BIT];
    receive = ctrl_value[SID_RECEIVE_BIT];
    source_key = ctrl_value[SID_KEY_BIT];
    untagged = ctrl_value[SID_UNTAGGED_BIT];
    mask = ctrl_value[SID_MASK_LSB+:2];
    vid = ctrl_value[SID_VID_LSB+:12];
    address = address_value;
  endfunction
endclass

// DECISION
// A committed frame in its receive buffer, kept in issue order until its
// words are certainly free
class jmm_frer_decision;
  int port;
  int words;
  bit pass;
  bit uncertain;  // may have been dropped as an overflow
  bit stripped;
  longint committed;  // last beat on the port
  longint decision_by;  // latest cycle the model allows for its decision
  longint presented = -1;  // first beat valid on host receive
  longint sent = -1;  // last beat on host receive
  jmm_frer_frame frame;
endclass

// TABLE CHANGE
// The table and TPID before a commit or a TPID write, kept while a frame may
// still have been identified or parsed with them
class jmm_frer_table_change;
  bit tpid_write;
  longint start;
  longint complete;
  jmm_frer_sid_entry table_before[STREAMS];
  bit [15:0] tpid_before;
endclass

// IDENTIFICATION RESULT, kept until no later table change can reach it
class jmm_frer_lookup;
  longint cycle;
  jmm_frer_frame frame;
  bit receive_side;
  string outcome;
endclass

// BLOCK MODEL
// Transaction-level model of the whole block. The drivers, monitors and the
// APB driver report what happens at the ports, and the model turns it into
// expected frames for the scoreboard and expected register values. The
// recovery records and counters are kept by the recovery model.
class jmm_frer_model;
  typedef enum {
    OVERFLOW_NONE,  // a frame that might not fit is an error of the stimulus
    OVERFLOW_EXACT,  // host stalled, occupancy known to the read-ahead margin
    OVERFLOW_TOLERANT  // a frame that might not fit may be missing
  } overflow_mode_e;

  jmm_frer_scoreboard scoreboard;
  jmm_frer_rcv_model rcv;

  // events not yet applied
  jmm_frer_event events[$];
  longint applied_until = -1;
  int lag = APB_WAIT_BOUND + 24;  // register writes are reported up to this late

  // reset and initialisation
  longint reset_cycle = 0;
  bit init_known;
  longint init_lo;  // last edge that read STATUS not initialised
  longint init_hi;  // first edge that read it initialised
  bit resync_pending[2];

  // registers
  bit [15:0] tpid;
  bit [63:0] lerr;
  bit [63:0] lerr_mask;
  bit [31:0] staging_addr_lo;
  bit [15:0] staging_addr_hi;
  bit [31:0] staging_ctrl;
  bit [5:0] commit_last;
  bit [5:0] rd_index;
  bit [5:0] gen_index;
  bit [5:0] ind_handle;
  bit [4:0] ind_select;
  bit [31:0] ind_data;
  bit [1:0] port_up;
  bit [31:0] counters[GLOBAL_COUNTERS];

  // stream table and generators
  jmm_frer_sid_entry sid_table[STREAMS];
  jmm_frer_table_change changes[$];
  jmm_frer_lookup lookups[$];
  bit [15:0] gen_seq[STREAMS];
  longint gen_reset_cycle[STREAMS];
  longint gen_reset_complete[STREAMS];
  longint gen_decided[STREAMS];  // identification of the last host frame tagged on the stream

  // receive buffers
  overflow_mode_e overflow_mode = OVERFLOW_NONE;
  jmm_frer_decision decisions[$];  // both ports, in issue order
  jmm_frer_frame port_drops[2][$];  // dropped at the port, words maybe still in use
  longint arriving_since[2];  // first beat of the frame on the line, -1 for none
  longint line_last[2] = '{-10, -10};  // last beat of the previous frame on the line
  bit started_gapless[2];  // the frame on the line follows the previous one without a gap
  bit gapless_short_may_drop;  // short frames without a gap may be dropped as overflows
  int discards_since_pass;

  // streams touched by a frame or software operation since the last reset
  bit touched[STREAMS];

  // recent operations, for the order rules of Requests that meet
  longint ind_start[STREAMS];
  longint ind_complete[STREAMS];
  longint frame_op_cycle[STREAMS];
  longint tick_cycle = -1;
  longint next_tick = -1;
  int ticks;

  int ambiguities;
  bit ambiguity_is_error = 1;
  int frames_committed;
  int frames_passed;

  function new();
    rcv = new();
    for (int i = 0; i < STREAMS; i++) sid_table[i] = new();
    clear_state();
  endfunction

  // RESET
  function void clear_state();
    tpid = TPID_RESET;
    lerr = 0;
    lerr_mask = 0;
    staging_addr_lo = 0;
    staging_addr_hi = 0;
    staging_ctrl = 0;
    commit_last = 0;
    rd_index = 0;
    gen_index = 0;
    ind_handle = 0;
    ind_select = 0;
    ind_data = 0;
    foreach (counters[i]) counters[i] = 0;
    for (int i = 0; i < STREAMS; i++) begin
      sid_table[i] = new();
      gen_seq[i] = 0;
      gen_reset_cycle[i] = -1000;
      gen_reset_complete[i] = -1000;
      gen_decided[i] = -1000;
      touched[i] = 0;
      ind_start[i] = -1000;
      ind_complete[i] = -1000;
      frame_op_cycle[i] = -1000;
    end
    changes.delete();
    lookups.delete();
    decisions.delete();
    foreach (port_drops[p]) port_drops[p].delete();
    arriving_since = '{-1, -1};
    discards_since_pass = 0;
    resync_pending = '{1, 1};
    tick_cycle = -1;
    next_tick = -1;
    rcv.reset();
  endfunction

  // Everything before the reset edge is applied and compared, then the
  // state is cleared. Frames on the receive lines keep their events, which
  // the ignore and resynchronisation rules then apply to.
  function void reset_asserted(longint cycle);
    jmm_frer_event kept[$];
    apply_until(cycle - 1);
    if (scoreboard != null) scoreboard.reset_flush();
    foreach (events[i])
      if (events[i].kind inside {jmm_frer_event::EV_RX_START, jmm_frer_event::EV_RX_ID,
                                 jmm_frer_event::EV_RX_END})
        kept.push_back(events[i]);
    events = kept;
    clear_state();
    reset_cycle = cycle;
    init_known = 0;
    applied_until = cycle - 1;
  endfunction

  function void set_init(longint lo, longint hi);
    init_lo = lo;
    init_hi = hi;
    init_known = 1;
    next_tick = hi + MILLISECOND_CYCLES;
    add_tick(next_tick);
  endfunction

  function void ambiguous(string text);
    ambiguities++;
    if (ambiguity_is_error) jmm_frer_report::fail({"stimulus the specification leaves open: ", text});
    else $display("MODEL order left open by the specification: %s", text);
  endfunction

  // EVENT QUEUE
  function void insert(jmm_frer_event e);
    int i = events.size();
    if (e.cycle <= applied_until)
      jmm_frer_report::fail($sformatf(
                            "model: event of kind %s at cycle %0d reported after cycle %0d was applied",
                            e.kind.name(), e.cycle, applied_until));
    while (i > 0 && events[i-1].rank() > e.rank()) i--;
    events.insert(i, e);
  endfunction

  function jmm_frer_event make(jmm_frer_event::kind_e kind, longint cycle, int port = 0,
                               jmm_frer_frame frame = null);
    jmm_frer_event e = new();
    e.kind = kind;
    e.cycle = cycle;
    e.port = port;
    e.frame = frame;
    return e;
  endfunction

  function void add_tick(longint cycle);
    insert(make(jmm_frer_event::EV_TICK, cycle));
  endfunction

  // Applies every event up to the cycle, except past a reset whose
  // initialisation time is not known yet.
  function void apply_until(longint cycle);
    while (events.size() > 0 && events[0].cycle <= cycle) begin
      if (!init_known && events[0].cycle >= reset_cycle) break;
      apply(events.pop_front());
    end
    if (init_known || cycle < reset_cycle) applied_until = cycle;
    else if (reset_cycle - 1 > applied_until) applied_until = reset_cycle - 1;
    if (scoreboard != null) scoreboard.compare();
  endfunction

  task run(virtual jmm_frer_ctl_if ctl);
    forever begin
      @(posedge ctl.clk);
      apply_until(cycle_now() - lag);
    end
  endtask

  // Applies everything reported so far, for a check that needs the model
  // to be up to date.
  function void catch_up();
    apply_until(cycle_now() - 1);
  endfunction

  function int pending_events();
    int count = 0;
    foreach (events[i]) if (events[i].kind != jmm_frer_event::EV_TICK) count++;
    return count;
  endfunction

  function void apply(jmm_frer_event e);
    case (e.kind)
      jmm_frer_event::EV_REG: register_write(e);
      jmm_frer_event::EV_PORT_UP: port_up = e.data[1:0];
      jmm_frer_event::EV_HTX: host_frame(e.frame, e.cycle);
      jmm_frer_event::EV_RX_START: rx_start(e.port, e.frame, e.cycle);
      jmm_frer_event::EV_RX_ID: rx_identify(e.port, e.frame, e.cycle);
      jmm_frer_event::EV_RX_END: rx_end(e.port, e.frame, e.cycle);
      jmm_frer_event::EV_HRX_DONE: host_done(e.cycle);
      jmm_frer_event::EV_HRX_PRESENT: host_presented(e.cycle);
      jmm_frer_event::EV_TICK: tick(e.cycle);
    endcase
  endfunction

  // REPORTS FROM THE TESTBENCH
  function void host_identified(jmm_frer_frame f, longint cycle);
    insert(make(jmm_frer_event::EV_HTX, cycle, 0, f));
  endfunction

  function void rx_started(int port, jmm_frer_frame f, longint cycle);
    insert(make(jmm_frer_event::EV_RX_START, cycle, port, f));
  endfunction

  function void rx_identified(int port, jmm_frer_frame f, longint cycle);
    insert(make(jmm_frer_event::EV_RX_ID, cycle, port, f));
  endfunction

  function void rx_ended(int port, jmm_frer_frame f, longint cycle);
    insert(make(jmm_frer_event::EV_RX_END, cycle, port, f));
  endfunction

  function void host_delivered(longint cycle);
    insert(make(jmm_frer_event::EV_HRX_DONE, cycle));
  endfunction

  function void host_presenting(longint cycle);
    insert(make(jmm_frer_event::EV_HRX_PRESENT, cycle));
  endfunction

  function void port_up_changed(bit [1:0] value, longint cycle);
    jmm_frer_event e = make(jmm_frer_event::EV_PORT_UP, cycle);
    e.data = value;
    insert(e);
  endfunction

  // A write takes effect at the start of its access. Every event before the
  // completing edge is applied, so a read that follows sees its result.
  function void apb_write(bit [11:0] addr, bit [31:0] data, longint start, longint complete);
    jmm_frer_event e = make(jmm_frer_event::EV_REG, start);
    e.addr = addr;
    e.data = data;
    e.complete = complete;
    insert(e);
    apply_until(complete - 1);
  endfunction

  // REGISTERS
  function void count(int index);
    counters[index]++;
  endfunction

  function void register_write(jmm_frer_event e);
    bit [31:0] data = e.data;
    if (e.addr >= REG_COUNTER_BASE && e.addr < REG_COUNTER_BASE + 4 * GLOBAL_COUNTERS &&
        e.addr[1:0] == 0) begin
      counters[(e.addr-REG_COUNTER_BASE)/4] = 0;
      return;
    end
    case (e.addr)
      REG_TPID: begin
        table_changed(1, e.cycle, e.complete);
        tpid = data[15:0];
        recheck_lookups(e.cycle);
      end
      REG_LERR_LO: lerr[31:0] &= ~data;
      REG_LERR_HI: lerr[63:32] &= ~data;
      REG_LERR_MASK_LO: lerr_mask[31:0] = data;
      REG_LERR_MASK_HI: lerr_mask[63:32] = data;
      REG_SID_ADDR_LO: staging_addr_lo = data;
      REG_SID_ADDR_HI: staging_addr_hi = data[15:0];
      REG_SID_CTRL: staging_ctrl = data & SID_CTRL_BITS;
      REG_SID_COMMIT: begin
        int index = data[5:0];
        table_changed(0, e.cycle, e.complete);
        sid_table[index].set(staging_ctrl, {staging_addr_hi, staging_addr_lo});
        sid_table[index].version++;
        commit_last = index;
      end
      REG_SID_RD_INDEX: rd_index = data[5:0];
      REG_GEN_INDEX: gen_index = data[5:0];
      REG_GEN_RESET: begin
        int h = data[5:0];
        if (gen_decided[h] >= e.cycle + 1 - GEN_RESET_NEAR_CYCLES)
          ambiguous($sformatf("generator reset of stream %0d at cycle %0d, a frame identified at %0d",
                              h, e.cycle, gen_decided[h]));
        gen_seq[h] = 0;
        gen_reset_cycle[h] = e.cycle;
        gen_reset_complete[h] = e.complete;
      end
      REG_IND_HANDLE: ind_handle = data[5:0];
      REG_IND_SELECT: ind_select = data[4:0];
      REG_IND_DATA: ind_data = data;
      REG_IND_CMD: indirect(data[1:0], e.cycle, e.complete);
      default: ;
    endcase
  endfunction

  function void indirect(int op, longint start, longint complete);
    int h = ind_handle;
    touched[h] = 1;
    if (frame_op_cycle[h] >= start - OPERATION_NEAR_CYCLES)
      ambiguous($sformatf("indirect operation %0d of stream %0d at cycle %0d, frame of it at %0d",
                          op, h, start, frame_op_cycle[h]));
    ind_start[h] = start;
    ind_complete[h] = complete;
    case (op)
      IND_READ: ind_data = rcv.sw_read(h, ind_select);
      IND_WRITE: rcv.sw_write(h, ind_select, ind_data, sid_table[h].version);
      IND_RESET: rcv.sw_reset(h);
      IND_CLEAR: rcv.sw_clear(h);
    endcase
  endfunction

  function bit [31:0] expected_read(bit [11:0] addr);
    jmm_frer_sid_entry e = sid_table[rd_index];
    if (addr >= REG_COUNTER_BASE && addr < REG_COUNTER_BASE + 4 * GLOBAL_COUNTERS &&
        addr[1:0] == 0)
      return counters[(addr-REG_COUNTER_BASE)/4];
    case (addr)
      REG_ID: return ID_VALUE;
      REG_STATUS: return {29'h0, port_up, init_known};
      REG_TPID: return {16'h0, tpid};
      REG_LERR_LO: return lerr[31:0];
      REG_LERR_HI: return lerr[63:32];
      REG_LERR_MASK_LO: return lerr_mask[31:0];
      REG_LERR_MASK_HI: return lerr_mask[63:32];
      REG_SID_ADDR_LO: return staging_addr_lo;
      REG_SID_ADDR_HI: return {16'h0, staging_addr_hi};
      REG_SID_CTRL: return staging_ctrl;
      REG_SID_COMMIT: return {26'h0, commit_last};
      REG_SID_RD_INDEX: return {26'h0, rd_index};
      REG_SID_RD_ADDR_LO: return e.address[31:0];
      REG_SID_RD_ADDR_HI: return {14'h0, e.version, e.address[47:32]};
      REG_SID_RD_CTRL: return e.ctrl();
      REG_GEN_INDEX: return {26'h0, gen_index};
      REG_GEN_SEQ: return {16'h0, gen_seq[gen_index]};
      REG_IND_HANDLE: return {26'h0, ind_handle};
      REG_IND_SELECT: return {27'h0, ind_select};
      REG_IND_DATA: return ind_data;
      default: return 32'h0;
    endcase
  endfunction

  function bit irq_expected();
    return (lerr & lerr_mask) != 0;
  endfunction

  // STREAM IDENTIFICATION
  function int identify_with(jmm_frer_frame f, bit receive_side,
                             jmm_frer_sid_entry entries[STREAMS], bit [15:0] tp);
    bit vlan = f.length() >= 16 && f.octets16(12) == tp;
    bit [11:0] vid = f.octets16(14);
    bit [47:0] da = f.address(0);
    bit [47:0] sa = f.address(6);
    for (int i = 0; i < STREAMS; i++) begin
      jmm_frer_sid_entry e = entries[i];
      if (!e.valid) continue;
      if (receive_side ? !e.receive : !e.transmit) continue;
      if ((e.source_key ? sa : da) != e.address) continue;
      if (e.untagged ? vlan : (!vlan || vid != e.vid)) continue;
      return i;
    end
    return -1;
  endfunction

  function int identify(jmm_frer_frame f, bit receive_side);
    return identify_with(f, receive_side, sid_table, tpid);
  endfunction

  // Parse of the VLAN tag and R-TAG with the current TPID
  function void parse(jmm_frer_frame f);
    int place;
    f.vlan = f.length() >= 16 && f.octets16(12) == tpid;
    place = f.vlan ? 16 : 12;
    f.rtag_offset = -1;
    if (f.length() >= place + RTAG_OCTETS && f.octets16(place) == RTAG_ETHERTYPE)
      f.rtag_offset = place;
  endfunction

  // Everything that identification and parsing decide for a frame
  function string lookup_outcome(jmm_frer_frame f, bit receive_side,
                                 jmm_frer_sid_entry entries[STREAMS], bit [15:0] tp);
    int handle = identify_with(f, receive_side, entries, tp);
    bit vlan = f.length() >= 16 && f.octets16(12) == tp;
    int place = vlan ? 16 : 12;
    bit rtag = f.length() >= place + RTAG_OCTETS && f.octets16(place) == RTAG_ETHERTYPE;
    if (handle < 0)
      return receive_side ? $sformatf("no entry, R-TAG %0d at %0d", rtag, place) : "no entry";
    return $sformatf("entry %0d version %0d mask %02b, R-TAG %0d at %0d", handle,
                     entries[handle].version, entries[handle].mask, rtag, place);
  endfunction

  function void table_changed(bit tpid_write, longint start, longint complete);
    jmm_frer_table_change c = new();
    c.tpid_write = tpid_write;
    c.start = start;
    c.complete = complete;
    foreach (sid_table[i]) c.table_before[i] = sid_table[i].copy();
    c.tpid_before = tpid;
    changes.push_back(c);
    while (changes.size() > 0 && changes[0].complete < start - 4 * MAX_LENGTH)
      void'(changes.pop_front());
  endfunction

  // The frame's first beat and last beat, from the host frame it was made
  // from where there is one
  static function longint first_of(jmm_frer_frame f);
    return f.source != null ? f.source.first_cycle : f.first_cycle;
  endfunction

  static function longint last_of(jmm_frer_frame f);
    return f.source != null ? f.source.last_cycle : f.last_cycle;
  endfunction

  // A frame identified inside the window of a table change may have used
  // the table before it. Identification after a commit's window uses the
  // new entry, and so does parsing of a frame whose first beat is after a
  // TPID write's window.
  function void note_lookup(jmm_frer_frame f, bit receive_side, longint cycle);
    jmm_frer_lookup l = new();
    l.cycle = cycle;
    l.frame = f;
    l.receive_side = receive_side;
    l.outcome = lookup_outcome(f, receive_side, sid_table, tpid);
    foreach (changes[i]) begin
      jmm_frer_table_change c = changes[i];
      bit open = c.tpid_write ? first_of(f) <= c.complete + TPID_SEEN_CYCLES :
          cycle <= c.complete + COMMIT_SEEN_CYCLES;
      if (open && lookup_outcome(f, receive_side, c.table_before, c.tpid_before) != l.outcome)
        ambiguous($sformatf("%s identified at cycle %0d, %s written from %0d to %0d",
                            f.describe(), cycle, c.tpid_write ? "TPID" : "SID_COMMIT", c.start,
                            c.complete));
    end
    while (lookups.size() > 0 && last_of(lookups[0].frame) >= 0 &&
           last_of(lookups[0].frame) < cycle - 1)
      void'(lookups.pop_front());
    lookups.push_back(l);
  endfunction

  // A frame whose last beat was not in before a TPID write may be parsed
  // with the new value. Frames identified before a commit use the old entry.
  function void recheck_lookups(longint cycle);
    foreach (lookups[i]) begin
      longint last = last_of(lookups[i].frame);
      if ((last < 0 || last >= cycle) &&
          lookup_outcome(lookups[i].frame, lookups[i].receive_side, sid_table, tpid) !=
          lookups[i].outcome)
        ambiguous($sformatf("TPID written at cycle %0d, %s identified at %0d and still arriving",
                            cycle, lookups[i].frame.describe(), lookups[i].cycle));
    end
  endfunction

  // HOST TRANSMIT
  function void host_frame(jmm_frer_frame f, longint cycle);
    int n = f.announced();
    jmm_frer_frame sent = new();
    int handle;
    bit [1:0] mask;
    int place;
    bit carries_rtag;
    bit tag;

    // The frame leaves with its announced length, padded with zeros.
    sent.data = new[n];
    foreach (sent.data[i]) sent.data[i] = i < f.data.size() ? f.data[i] : 8'h00;
    if (f.data.size() != n) count(CNT_HTX_LEN_ERR);
    if (n < MIN_LENGTH) begin
      count(CNT_HTX_SHORT);
      return;
    end
    if (n > MAX_LENGTH) begin
      count(CNT_HTX_LONG);
      return;
    end

    sent.source = f;
    handle = identify(sent, 0);
    note_lookup(sent, 0, cycle);
    place = n >= 16 && sent.octets16(12) == tpid ? 16 : 12;
    carries_rtag = n >= place + RTAG_OCTETS && sent.octets16(place) == RTAG_ETHERTYPE;
    mask = handle >= 0 ? sid_table[handle].mask : f.mask;
    tag = handle >= 0 && !carries_rtag;
    if (tag && n + RTAG_OCTETS > MAX_LENGTH) begin
      count(CNT_HTX_LONG);
      return;
    end

    // Down ports leave the mask, and a frame with no port left is not tagged.
    for (int p = 0; p < 2; p++)
      if (mask[p] && !port_up[p]) begin
        mask[p] = 0;
        count(CNT_TXA_DOWN + p);
      end
    if (mask == 0) begin
      count(CNT_HTX_NO_PORT);
      return;
    end

    if (tag) begin
      if (f.first_cycle <= gen_reset_complete[handle])
        ambiguous($sformatf("%s started at cycle %0d, generator reset access %0d to %0d",
                            f.describe(), f.first_cycle, gen_reset_cycle[handle],
                            gen_reset_complete[handle]));
      gen_decided[handle] = cycle;
      insert_rtag(sent, place, gen_seq[handle]);
      gen_seq[handle]++;
      count(CNT_HTX_TAGGED);
    end
    count(CNT_HTX_FRAME);
    for (int p = 0; p < 2; p++)
      if (mask[p]) begin
        jmm_frer_frame e = new();
        e.data = sent.data;
        e.tuser_length = sent.data.size();
        e.port = p;
        e.source = f;
        e.what = f.what;
        count(CNT_TXA_FRAME + p);
        if (scoreboard != null) scoreboard.expect_frame(p, e);
      end
  endfunction

  static function void insert_rtag(jmm_frer_frame f, int place, bit [15:0] seq);
    byte unsigned longer[] = new[f.data.size() + RTAG_OCTETS];
    byte unsigned rtag[RTAG_OCTETS] = '{RTAG_ETHERTYPE[15:8], RTAG_ETHERTYPE[7:0], 8'h00, 8'h00,
                                        seq[15:8], seq[7:0]};
    foreach (longer[i])
      longer[i] = i < place ? f.data[i] :
          i < place + RTAG_OCTETS ? rtag[i-place] : f.data[i-RTAG_OCTETS];
    f.data = longer;
  endfunction

  // PORT RECEIVE
  function bit port_live(longint cycle);
    return init_known && cycle > init_hi + 2;
  endfunction

  static function int words_of(int octets);
    return (octets + WORD_OCTETS - 1) / WORD_OCTETS;
  endfunction

  function void rx_start(int port, jmm_frer_frame f, longint cycle);
    f.overflow = 0;
    f.overflow_possible = 0;
    f.words = words_of(f.length() > MAX_LENGTH ? MAX_LENGTH + 1 : f.length());
    arriving_since[port] = cycle;
    started_gapless[port] = cycle == line_last[port] + 1;
  endfunction

  function void rx_identify(int port, jmm_frer_frame f, longint cycle);
    int handle;
    parse(f);
    handle = identify(f, 1);
    f.handle_valid = handle >= 0;
    f.handle = handle >= 0 ? handle : 0;
    f.version = handle >= 0 ? sid_table[handle].version : 0;
    f.seq_valid = f.rtag_offset >= 0;
    f.seq = f.seq_valid ? f.octets16(f.rtag_offset + 4) : 0;
    if (port_live(cycle)) note_lookup(f, 1, cycle);
  endfunction

  function void rx_end(int port, jmm_frer_frame f, longint cycle);
    arriving_since[port] = -1;
    line_last[port] = cycle;
    if (!init_known || cycle < init_lo - 2) return;
    if (cycle <= init_hi + 2) begin
      ambiguous($sformatf("port %s: %s ends at cycle %0d, initialisation between %0d and %0d",
                          port_name(port), f.describe(), cycle, init_lo, init_hi));
      return;
    end
    if (resync_pending[port]) begin
      resync_pending[port] = 0;
      count(rx_counter(port, CNT_RXA_RESYNC));
    end else if (f.bad) count(rx_counter(port, CNT_RXA_BAD));
    else if (f.length() > MAX_LENGTH) count(rx_counter(port, CNT_RXA_LONG));
    else if (f.length() < MIN_LENGTH) count(rx_counter(port, CNT_RXA_RUNT));
    else begin
      buffer_decision(port, f);
      // A short frame right behind the previous one can outrun identification.
      if (!f.overflow && gapless_short_may_drop && started_gapless[port] &&
          f.length() < GAPLESS_MIN_LENGTH)
        f.overflow_possible = 1;
      if (!f.overflow) begin
        commit(port, f, cycle);
        prune(cycle);
        return;
      end
      count(rx_counter(port, CNT_RXA_OVERFLOW));
    end
    port_drops[port].push_back(f);
    prune(cycle);
  endfunction

  // BUFFER OCCUPANCY
  // Host receive takes decisions in issue order, those of up to
  // DECISIONS_AHEAD passed frames with the one leaving. A discarded frame is
  // skipped once every earlier decision is taken, its buffer has read every
  // word of the earlier passed frames of its port, and fewer than
  // RETURN_WAIT_FRAMES frames of its port wait to give their words back,
  // which a frame does from its skip or the read of its last word. The
  // buffers read at most READ_AHEAD_WORDS words ahead of host receive, in
  // the order host receive takes them. A frame counts against the frame
  // limit from its commit until it is skipped or host receive has taken its
  // last beat. It holds its words from its first beat until it gives them
  // back, in commit order in each buffer, at most FREE_CYCLES after it was
  // skipped or taken and one cycle after the frame of its port before it.
  // A frame dropped at the port may hold words until FREE_CYCLES after its
  // last beat. Every decision gets the earliest and latest cycles at which
  // it leaves the frame count and gives its words back.
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  static function longint later(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function void release_bounds(output longint frame_lo[], output longint frame_hi[],
                               output longint words_lo[], output longint words_hi[]);
    int n = decisions.size();
    longint next_pass_sent[] = new[n];
    longint following = NEVER;
    longint ahead[DECISIONS_AHEAD+1];  // last beats of the nearest certain passed frames ahead
    longint any_ahead[DECISIONS_AHEAD];  // the same of every passed frame that may be there
    longint taken_by = -1;  // every decision so far taken, NEVER when not known
    int skipped = 0;  // discarded frames since the last passed one
    longint end_word[] = new[n];  // words of certain passed frames up to this one's end
    int words_so_far = 0;
    int cursor = 0;  // certain passed frame that holds the word READ_AHEAD_WORDS back
    int last_pass[2] = '{-1, -1};  // last passed frame of the port that may be there
    longint read_from[2] = '{-1, -1};  // earliest read of every certain passed word of the port
    longint back_lo[2] = '{-1, -1};  // words of the port's last frame given back
    longint back_hi[2] = '{-1, -1};
    bit port_certain[2][$];  // every frame of the port in commit order
    longint port_wait_lo[2][$];  // earliest cycle it was skipped or read
    longint port_back_lo[2][$];  // and the bounds of its give-back
    longint port_back_hi[2][$];
    frame_lo = new[n];
    frame_hi = new[n];
    words_lo = new[n];
    words_hi = new[n];
    foreach (ahead[k]) ahead[k] = -1;
    foreach (any_ahead[k]) any_ahead[k] = -1;
    for (int i = n - 1; i >= 0; i--) begin
      next_pass_sent[i] = following;
      if (decisions[i].pass) following = decisions[i].sent >= 0 ? decisions[i].sent : NEVER;
    end

    foreach (decisions[i]) begin
      jmm_frer_decision d = decisions[i];
      int p = d.port;
      longint done_lo, done_hi;
      longint wait_lo = -1;
      longint last_beat = d.sent >= 0 ? d.sent : NEVER;
      if (d.pass) begin
        done_lo = d.uncertain ? -1 : last_beat;
        done_hi = last_beat;

        // Latest cycle of its decision
        if (taken_by == NEVER || any_ahead[DECISIONS_AHEAD-1] == NEVER) taken_by = NEVER;
        else begin
          taken_by = taken_by + skipped + 1;
          if (taken_by <= any_ahead[DECISIONS_AHEAD-1]) taken_by = any_ahead[DECISIONS_AHEAD-1] + 1;
          if (taken_by < d.decision_by) taken_by = d.decision_by;
        end
        if (d.presented >= 0 && d.presented < taken_by) taken_by = d.presented;
        else if (d.sent >= 0 && d.sent < taken_by) taken_by = d.sent;
        skipped = 0;

        for (int k = DECISIONS_AHEAD - 1; k > 0; k--) any_ahead[k] = any_ahead[k-1];
        any_ahead[0] = last_beat;
        if (!d.uncertain) begin
          for (int k = DECISIONS_AHEAD; k > 0; k--) ahead[k] = ahead[k-1];
          ahead[0] = last_beat;
          words_so_far += d.words;
          end_word[i] = words_so_far;

          // Host receive has begun the frame that holds the word
          // READ_AHEAD_WORDS before this frame's last one.
          while (cursor < i && (!decisions[cursor].pass || decisions[cursor].uncertain ||
                                end_word[cursor] <= words_so_far - READ_AHEAD_WORDS - 1))
            cursor++;
          if (words_so_far <= READ_AHEAD_WORDS) read_from[p] = -1;
          else read_from[p] = decisions[cursor].presented >= 0 ? decisions[cursor].presented :
              decisions[cursor].sent >= 0 ? decisions[cursor].sent : NEVER;
          wait_lo = read_from[p];
        end
        last_pass[p] = i;
      end else begin
        longint decided_lo = ahead[DECISIONS_AHEAD];
        longint decided_hi = taken_by == NEVER ? NEVER : taken_by + skipped + 1;
        longint read_lo = -1, read_hi = -1;
        skipped++;
        if (decided_hi < d.decision_by) decided_hi = d.decision_by;
        if (next_pass_sent[i] < decided_hi) decided_hi = next_pass_sent[i];

        read_lo = read_from[p];

        // Latest read: host receive has taken the last beat, or presents the
        // first one of a frame of one word
        if (last_pass[p] >= 0) begin
          jmm_frer_decision last = decisions[last_pass[p]];
          read_hi = last.sent >= 0 ? last.sent :
              last.words == 1 && last.presented >= 0 ? last.presented : NEVER;
        end

        done_lo = d.uncertain ? -1 : later(later(d.committed, decided_lo), read_lo);
        done_hi = later(decided_hi, read_hi);

        // Fewer than RETURN_WAIT_FRAMES frames of the port waiting to give
        // their words back, of those that certainly wait and of those that
        // may
        if (!d.uncertain && done_lo != NEVER)
          done_lo = return_wait(p, done_lo, 1, port_certain, port_wait_lo, port_back_lo, port_back_hi);
        if (done_hi != NEVER)
          done_hi = return_wait(p, done_hi, 0, port_certain, port_wait_lo, port_back_lo, port_back_hi);
        wait_lo = done_lo;
      end
      if (!d.pass || d.uncertain) end_word[i] = words_so_far;

      frame_lo[i] = done_lo;
      frame_hi[i] = done_hi == NEVER ? NEVER : done_hi + FREE_CYCLES;
      if (!d.uncertain) begin
        words_lo[i] = later(done_lo, back_lo[p]);
        back_lo[p] = words_lo[i];
      end else words_lo[i] = -1;
      words_hi[i] = done_hi == NEVER || back_hi[p] == NEVER ? NEVER :
          later(done_hi + FREE_CYCLES, back_hi[p] + 1);
      back_hi[p] = words_hi[i];
      port_certain[p].push_back(!d.uncertain);
      port_wait_lo[p].push_back(d.uncertain ? -1 : wait_lo);
      port_back_lo[p].push_back(words_lo[i]);
      port_back_hi[p].push_back(words_hi[i]);
    end
  endfunction

  // First cycle from start on at which fewer than RETURN_WAIT_FRAMES earlier
  // frames of the port wait to give their words back. A frame waits from the
  // cycle it was skipped or its buffer read its last word. With sure set only
  // the frames that certainly wait are counted, which gives the earliest such
  // cycle, otherwise every frame that may wait, which gives the latest. When
  // a discarded frame is skipped every earlier frame of its port has been
  // skipped or read, so the certain ones wait until their words are back.
  // The bounds of give-back rise in commit order, so the scan ends at the
  // first frame that has given its words back.
  function longint return_wait(int p, longint start, bit sure, const ref bit certain[2][$],
                               const ref longint wait_lo[2][$], const ref longint back_lo[2][$],
                               const ref longint back_hi[2][$]);
    longint t = start;
    forever begin
      int waiting = 0;
      longint first_back = NEVER;
      for (int j = back_hi[p].size() - 1; j >= 0 && waiting < RETURN_WAIT_FRAMES; j--) begin
        if (sure) begin
          if (!certain[p][j]) continue;
          if (back_lo[p][j] <= t) break;
          waiting++;
          first_back = back_lo[p][j];
        end else begin
          if (back_hi[p][j] < t) break;
          if (wait_lo[p][j] <= t) begin
            waiting++;
            first_back = back_hi[p][j] == NEVER ? NEVER : back_hi[p][j] + 1;
          end
        end
      end
      if (waiting < RETURN_WAIT_FRAMES) return t;
      if (first_back == NEVER) return NEVER;
      t = first_back;
    end
  endfunction

  // Counts the words and frames of a port that are certainly in use at a
  // cycle and those that may be.
  function void occupancy(int port, longint at, output int sure_words, output int maybe_words,
                          output int sure_frames, output int maybe_frames);
    longint frame_lo[], frame_hi[], words_lo[], words_hi[];
    release_bounds(frame_lo, frame_hi, words_lo, words_hi);
    sure_words = 0;
    maybe_words = 0;
    sure_frames = 0;
    maybe_frames = 0;
    foreach (decisions[i]) begin
      if (decisions[i].port != port) continue;
      if (at < words_lo[i]) sure_words += decisions[i].words;
      if (at <= words_hi[i]) maybe_words += decisions[i].words;
      if (at < frame_lo[i]) sure_frames++;
      if (at <= frame_hi[i]) maybe_frames++;
    end
    for (int i = 0; i < port_drops[port].size(); i++)
      if (at <= port_drops[port][i].last_cycle + FREE_CYCLES) maybe_words += port_drops[port][i].words;
  endfunction

  // A frame fits for certain when the words that may be in use at its first
  // beat leave room for it and the frames that may be in the buffer at its
  // last beat are under the limit. It overflows for certain when the words
  // or frames certainly in use at its last beat leave no room.
  function void buffer_decision(int port, jmm_frer_frame f);
    int sure_words, maybe_words, sure_frames, maybe_frames;
    int first_maybe_words, unused_words, unused_frames, unused_maybe_frames;
    bit fits, overflows;
    occupancy(port, f.first_cycle, unused_words, first_maybe_words, unused_frames,
              unused_maybe_frames);
    occupancy(port, f.last_cycle, sure_words, maybe_words, sure_frames, maybe_frames);
    fits = first_maybe_words + f.words <= BUFFER_WORDS && maybe_frames < RX_BUFFER_FRAMES;
    overflows = sure_words + f.words > BUFFER_WORDS || sure_frames >= RX_BUFFER_FRAMES;
    if (fits) return;
    if (overflows && overflow_mode != OVERFLOW_NONE) f.overflow = 1;
    else if (overflow_mode == OVERFLOW_TOLERANT) f.overflow_possible = 1;
    else
      ambiguous($sformatf(
                "port %s: %s of %0d words, %0d to %0d words and %0d to %0d frames in the buffer",
                port_name(port), f.describe(), f.words, sure_words, first_maybe_words, sure_frames,
                maybe_frames));
  endfunction

  // Forgets what no frame on the lines can still meet.
  function void prune(longint cycle);
    longint horizon = cycle;
    longint frame_lo[], frame_hi[], words_lo[], words_hi[];
    int gone = 0;
    foreach (arriving_since[p])
      if (arriving_since[p] >= 0 && arriving_since[p] < horizon) horizon = arriving_since[p];
    horizon -= 2 * FREE_CYCLES;
    release_bounds(frame_lo, frame_hi, words_lo, words_hi);
    while (gone < decisions.size() && frame_hi[gone] < horizon && words_hi[gone] < horizon &&
           (!decisions[gone].pass || decisions[gone].sent >= 0))
      gone++;
    repeat (gone) void'(decisions.pop_front());
    foreach (port_drops[p])
      while (port_drops[p].size() > 0 && port_drops[p][0].last_cycle + FREE_CYCLES < horizon)
        void'(port_drops[p].pop_front());
  endfunction

  function void commit(int port, jmm_frer_frame f, longint cycle);
    bit pass, strip, stale;
    jmm_frer_decision d = new();
    count(rx_counter(port, CNT_RXA_FRAME));
    frames_committed++;
    if (f.handle_valid) begin
      int h = f.handle;
      touched[h] = 1;
      if (cycle >= ind_start[h] - OPERATION_NEAR_CYCLES && cycle <= ind_complete[h])
        ambiguous($sformatf("%s of stream %0d ends at cycle %0d, indirect access %0d to %0d",
                            f.describe(), h, cycle, ind_start[h], ind_complete[h]));
      if (tick_cycle >= 0 && cycle <= tick_cycle + TICK_SPREAD_CYCLES && tick_sensitive(h))
        ambiguous($sformatf("%s of stream %0d ends at cycle %0d, millisecond at %0d",
                            f.describe(), h, cycle, tick_cycle));
      frame_op_cycle[h] = cycle;
    end
    rcv.frame(port, f.handle_valid, f.handle, f.version, f.seq_valid, f.seq, pass, strip, stale);
    if (stale) count(rx_counter(port, CNT_RXA_STALE));
    else if (!pass) count(rx_counter(port, CNT_RXA_DISCARD));
    f.passed = pass && !stale;
    d.port = port;
    d.words = f.words;
    d.pass = f.passed;
    d.uncertain = f.overflow_possible;
    d.committed = cycle;
    d.decision_by = cycle + DECISION_CYCLES;
    if (tick_cycle >= 0 && cycle <= tick_cycle + TICK_SPREAD_CYCLES &&
        d.decision_by < tick_cycle + TICK_SPREAD_CYCLES)
      d.decision_by = tick_cycle + TICK_SPREAD_CYCLES;
    d.frame = f;
    d.stripped = f.passed && strip && f.rtag_offset >= 0 && f.length() >= STRIP_MIN_LENGTH;
    decisions.push_back(d);
    if (f.passed) deliver(port, f, d.stripped);
    else discards_since_pass++;
  endfunction

  function void deliver(int port, jmm_frer_frame f, bit strip);
    jmm_frer_frame e = new();
    if (!strip) e.data = f.data;
    else begin
      e.data = new[f.length() - RTAG_OCTETS];
      foreach (e.data[i]) e.data[i] = i < f.rtag_offset ? f.data[i] : f.data[i+RTAG_OCTETS];
    end
    e.port = port;
    e.handle = f.handle;
    e.handle_valid = f.handle_valid;
    e.seq = f.seq;
    e.seq_valid = f.seq_valid;
    e.tuser_length = e.data.size();
    e.source = f;
    e.what = f.what;
    e.may_drop = f.overflow_possible;
    e.discards_before = discards_since_pass;
    discards_since_pass = 0;
    if (f.overflow_possible && f.handle_valid)
      ambiguous($sformatf("%s of stream %0d may be dropped, which would change its recovery state",
                          f.describe(), f.handle));
    frames_passed++;
    if (scoreboard != null) scoreboard.expect_frame(OUT_HOST, e);
  endfunction

  // Host receive sent the last beat of the oldest passed frame still in a
  // buffer. Frames found missing by then are settled first.
  function void host_done(longint cycle);
    count(CNT_HRX_FRAME);
    if (scoreboard != null) scoreboard.compare();
    foreach (decisions[i])
      if (decisions[i].pass && decisions[i].sent < 0) begin
        decisions[i].sent = cycle;
        decisions[i].uncertain = 0;
        break;
      end
    prune(cycle);
  endfunction

  // Host receive presented the first beat of the oldest passed frame not yet
  // presented, so every decision up to it has been taken.
  function void host_presented(longint cycle);
    foreach (decisions[i])
      if (decisions[i].pass && decisions[i].presented < 0 && decisions[i].sent < 0) begin
        decisions[i].presented = cycle;
        break;
      end
  endfunction

  // A frame that the scoreboard found missing in tolerant mode was dropped
  // as an overflow.
  function void missing_overflow(jmm_frer_frame expected);
    jmm_frer_frame f = expected.source;
    int port = f.port;
    counters[rx_counter(port, CNT_RXA_FRAME)]--;
    count(rx_counter(port, CNT_RXA_OVERFLOW));
    foreach (decisions[i])
      if (decisions[i].frame == f) begin
        decisions.delete(i);
        break;
      end
    port_drops[port].push_back(f);
  endfunction

  // Nothing is left in the buffers once the block has drained.
  function void drained();
    decisions.delete();
    foreach (port_drops[p]) port_drops[p].delete();
  endfunction

  // TICKS
  function bit tick_sensitive(int h);
    bit [31:0] cfg0 = rcv.sw_read(h, SEL_CFG0);
    return cfg0[CFG0_EN_BIT] && (cfg0[CFG0_RESET_MS_LSB+:16] != 0 || cfg0[CFG0_LAT_BIT]);
  endfunction

  function void tick(longint cycle);
    for (int h = 0; h < STREAMS; h++)
      if (touched[h] && frame_op_cycle[h] >= cycle - OPERATION_NEAR_CYCLES && tick_sensitive(h))
        ambiguous($sformatf("frame of stream %0d ends at cycle %0d, millisecond at %0d", h,
                            frame_op_cycle[h], cycle));
    tick_cycle = cycle;
    ticks++;
    rcv.tick();
    while (rcv.lerr_events.size() > 0) lerr[rcv.lerr_events.pop_front()] = 1'b1;
    next_tick = cycle + MILLISECOND_CYCLES;
    add_tick(next_tick);
  endfunction
endclass
