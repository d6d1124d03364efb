// FIT CHECK MODEL
// Gate states, hold and the next close of every class on the time line the
// tests set up, from the lists, change and restart times and the time
// steps. A segment starts at a cycle (enable, time step, admin write during
// a restart wait) and holds the entry starts known from then on. An entry
// starting at t is in force from the cycle after the first one whose time
// is at or after t.
class jmm_fit_event;
  longint   t;
  bit [7:0] gates;
  bit [1:0] op;
  bit       first;  // entry 0 after a switch or restart, loads the hold bit
endclass

class jmm_fit_segment;
  longint       first_cycle;
  bit     [7:0] gates;  // in force before its first entry
  jmm_fit_event events[$];
endclass

// A frame held against the model when its first beat is taken
class jmm_fit_probe;
  jmm_frame frame;
  bit       lone;  // its client and the wire are free, so it is taken two cycles after it is eligible
  bit       judged;
  longint   eligible_cycle = -1;  // cycle two before the first beat was taken
  longint   close = -1;  // next close then, -1 for none
  longint   run_start = -1;  // first cycle of the last unbroken eligible run before the first beat
  string    what;
endclass

class jmm_fit_model;
  localparam longint PipelineNs = 31;
  localparam longint HorizonNs = 3_000_000;
  localparam longint EdgeNs = 8;  // hold is not compared this close to one of its edges

  jmm_time_model clock;
  bit gate_built = 1;
  int hold_advance = 128;
  jmm_fit_segment segments[$];
  longint loose_from[$];  // cycles whose gates the specification leaves open
  longint loose_to[$];
  longint hold_loose_from[$];  // times whose hold is left open, around switches
  longint hold_loose_to[$];
  longint cap_from[$];  // cycles of a change or restart computation
  longint cap_to[$];
  longint cap_ns[$];  // T_req + G or T_new + G, the latest next close then

  function new(jmm_time_model clock);
    this.clock = clock;
    void'(begin_segment(0, 8'hFF));
  endfunction

  // -1 before the time is known
  function longint ns(longint cycle);
    if (!clock.known() || cycle < clock.stretches[0].cycle) return -1;
    return longint'(clock.ns_at(cycle));
  endfunction

  // First cycle from 'from' on whose time is at or after t, the time rising from there
  function longint first_cycle(longint t, longint from);
    longint low = from;
    longint high = from + 1;
    while (ns(high) < t) begin
      low  = high;
      high = from + 2 * (high - from);
    end
    while (low < high) begin
      longint middle = (low + high) / 2;
      if (ns(middle) >= t) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // SCHEDULE
  function jmm_fit_segment begin_segment(longint first_cycle, bit [7:0] gates);
    jmm_fit_segment segment = new();
    segment.first_cycle = first_cycle;
    segment.gates = gates;
    while (segments.size() > 0 && segments[$].first_cycle >= first_cycle)
    void'(segments.pop_back());
    segments.push_back(segment);
    return segment;
  endfunction

  // Same entries, new states before them (an admin write while a list waits)
  function void restate(longint first_cycle, bit [7:0] gates);
    jmm_fit_segment previous = segments[$];
    jmm_fit_segment segment = begin_segment(first_cycle, gates);
    if (segment != previous) segment.events = previous.events;
  endfunction

  function void loose(longint from, longint to);
    loose_from.push_back(from);
    loose_to.push_back(to);
  endfunction

  function void hold_loose(longint from, longint to);
    hold_loose_from.push_back(from);
    hold_loose_to.push_back(to);
  endfunction

  // Entries of a list from t0 on, replacing every known entry at or after t0
  function void walk(jmm_gate_list list, longint t0);
    jmm_fit_segment segment = segments[$];
    bit first = 1;
    while (segment.events.size() > 0 && segment.events[$].t >= t0) void'(segment.events.pop_back());
    for (longint start = t0; start < t0 + HorizonNs; start += list.cycle_time) begin
      longint t = start;
      for (int i = 0; i < list.length() && t < start + list.cycle_time; i++) begin
        jmm_fit_event item = new();
        item.t = t;
        item.gates = list.gates[i];
        item.op = 2'(list.op[i]);
        item.first = first;
        first = 0;
        segment.events.push_back(item);
        t += list.interval[i];
      end
    end
  endfunction

  // A change switching at t_ch. The hold of the last advance before it is
  // left open, except before a first list.
  function void change(jmm_gate_list list, longint t_change, bit first_list = 0);
    if (!first_list) hold_loose(t_change - 2 * hold_advance, t_change + EdgeNs);
    walk(list, t_change);
  endfunction

  // A change or restart time computed from T_req or T_new in 'cycle'. The
  // cap holds for the 92 cycles of the computation, taken two short at
  // either end.
  function void computing(longint cycle, longint guard);
    cap_from.push_back(cycle + 1);
    cap_to.push_back(cycle + 90);
    cap_ns.push_back(ns(cycle) + guard);
  endfunction

  // Whether a computation ends between two cycles, so the first eligible
  // cycle is not exact
  function bit cap_ends_between(longint from, longint to);
    if (!gate_built) return 0;
    foreach (cap_to[i]) if (cap_to[i] >= from - 8 && cap_to[i] <= to + 8) return 1;
    return 0;
  endfunction

  // EVALUATION
  function jmm_fit_segment segment_of(longint cycle);
    for (int i = segments.size() - 1; i >= 0; i--)
    if (segments[i].first_cycle <= cycle) return segments[i];
    return segments[0];
  endfunction

  function bit checked(longint cycle);
    foreach (loose_from[i]) if (cycle >= loose_from[i] && cycle <= loose_to[i]) return 0;
    return 1;
  endfunction

  function bit checked_between(longint from, longint to);
    foreach (loose_from[i]) if (loose_to[i] >= from && loose_from[i] <= to) return 0;
    return 1;
  endfunction

  // Index of the last entry in force in the cycle, -1 before the segment's first
  function int in_force(jmm_fit_segment segment, longint cycle);
    longint x;
    int low = 0;
    int high = segment.events.size();
    if (cycle <= segment.first_cycle) return -1;
    x = ns(cycle - 1);
    while (low < high) begin
      int middle = (low + high) / 2;
      if (segment.events[middle].t <= x) low = middle + 1;
      else high = middle;
    end
    return low - 1;
  endfunction

  function bit [7:0] gates_at(longint cycle);
    jmm_fit_segment segment;
    int index;
    if (!gate_built) return 8'hFF;
    segment = segment_of(cycle);
    index = in_force(segment, cycle);
    return index < 0 ? segment.gates : segment.events[index].gates;
  endfunction

  // Next close of a class open in the cycle: the first entry start not yet in
  // force at which its bit goes from 1 to 0. -1 when there is none.
  function longint next_close(int cls, longint cycle);
    jmm_fit_segment segment;
    int index;
    if (!gate_built) return -1;
    segment = segment_of(cycle);
    index = in_force(segment, cycle);
    if (!gates_at(cycle) [cls]) return -1;
    for (int i = index + 1; i < segment.events.size(); i++)
    if (!segment.events[i].gates[cls]) return segment.events[i].t;
    return -1;
  endfunction

  function longint end_ns(int length, longint cycle);
    return ns(cycle) + PipelineNs + jmm_gate_model::wire_ns(length);
  endfunction

  // Next close as the fit check may take it, the computation cap included
  function longint capped_close(int cls, longint cycle);
    longint close = next_close(cls, cycle);
    if (!gate_built) return close;
    foreach (cap_from[i])
    if (cycle >= cap_from[i] && cycle <= cap_to[i] && (close < 0 || cap_ns[i] < close))
      close = cap_ns[i];
    return close;
  endfunction

  function bit eligible(int cls, int length, longint cycle);
    longint close;
    if (!gates_at(cycle) [cls]) return 0;
    close = capped_close(cls, cycle);
    return close < 0 || end_ns(length, cycle) <= close;
  endfunction

  // Next cycle after this one in which the entry in force or the segment changes
  function longint next_change(longint cycle);
    jmm_fit_segment segment = segment_of(cycle);
    int index = in_force(segment, cycle);
    longint next = -1;
    foreach (segments[i])
    if (segments[i].first_cycle > cycle) begin
      next = segments[i].first_cycle;
      break;
    end
    foreach (cap_to[i]) if (cap_to[i] + 1 > cycle && (next < 0 || cap_to[i] + 1 < next)) next = cap_to[i] + 1;
    if (index + 1 < segment.events.size()) begin
      longint from = cycle - 1 > segment.first_cycle ? cycle - 1 : segment.first_cycle;
      longint entry = first_cycle(segment.events[index+1].t, from) + 1;
      if (entry <= cycle) entry = cycle + 1;
      if (next < 0 || entry < next) next = entry;
    end
    return next;
  endfunction

  // First cycle from 'from' to 'limit' in which the frame is eligible, -1 if none.
  // Within one entry the distance to its close only shrinks, so a frame that
  // does not fit waits for the next entry.
  function longint first_eligible(int cls, int length, longint from, longint limit);
    longint cycle = from;
    while (cycle <= limit) begin
      longint next;
      if (eligible(cls, length, cycle)) return cycle;
      if (!gate_built) return -1;
      next = next_change(cycle);
      if (next < 0) return -1;
      cycle = next;
    end
    return -1;
  endfunction

  // First cycle of the unbroken eligible run that ends in 'last', not before 'head'
  function longint run_start(int cls, int length, longint head, longint last);
    longint cycle = last;
    if (!eligible(cls, length, last)) return -1;
    while (cycle > head && eligible(cls, length, cycle - 1)) cycle--;
    return cycle;
  endfunction

  // Classes that some entry opens from the cycle on, within span ns
  function bit [7:0] classes_ahead(longint cycle, longint span);
    jmm_fit_segment segment = segment_of(cycle);
    longint x = ns(cycle);
    bit [7:0] all = 0;
    foreach (segment.events[i])
    if (segment.events[i].t >= x && segment.events[i].t < x + span) all |= segment.events[i].gates;
    return all;
  endfunction

  // HOLD
  // 1 or 0, or -1 near an edge or a switch. The gate walker's hold bit, or a
  // Set-And-Hold-MAC entry the hold walker has entered and the gate walker
  // has not.
  function int hold_at(longint cycle);
    jmm_fit_segment segment;
    longint x;
    int index;
    bit walker_bit = 0;
    bit pending = 0;
    if (!gate_built) return 0;
    segment = segment_of(cycle);
    if (cycle <= segment.first_cycle + 4) return -1;
    x = ns(cycle - 1);
    foreach (hold_loose_from[i]) if (x >= hold_loose_from[i] && x <= hold_loose_to[i]) return -1;
    index = in_force(segment, cycle);
    for (int i = 0; i <= index; i++) begin
      jmm_fit_event item = segment.events[i];
      if (item.first) walker_bit = item.op == JMM_GCL_OP_HOLD;
      else if (item.op == JMM_GCL_OP_HOLD) walker_bit = 1;
      else if (item.op == JMM_GCL_OP_RELEASE) walker_bit = 0;
    end
    foreach (segment.events[i]) begin
      jmm_fit_event item = segment.events[i];
      if (item.t > x + hold_advance + EdgeNs) break;
      if (x >= item.t - EdgeNs && x <= item.t + EdgeNs) return -1;
      if (item.op != JMM_GCL_OP_HOLD) continue;
      if (x >= item.t - hold_advance - EdgeNs && x <= item.t - hold_advance + EdgeNs) return -1;
      if (x >= item.t - hold_advance && x < item.t) pending = 1;
    end
    return walker_bit || pending;
  endfunction
endclass
