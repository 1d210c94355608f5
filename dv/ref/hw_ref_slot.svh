// ============================================================================
// hw_ref_slot.svh  Slot grid and weighted round robin of the scheduler
// ============================================================================

localparam int unsigned SlotClasses      = MaxClusters + 1;
localparam int unsigned SlotQuantumFlits = 9;
localparam int unsigned SlotCarryFlits   = 8;
localparam int unsigned SlotHeldFlits    = 9;

// One slot as the model expects it. An idle slot belongs to the run of the
// cluster in owner, an empty slot has no owner. A slot of a credit-bound
// class is open: it carries the packet in flits and payload, or it is a
// held slot, and either is charged to the class.
typedef struct {
  int          owner;
  bit          idle;
  bit          open;
  int unsigned flits;
  int unsigned payload;
} slot_ref_t;

// A packet waiting in its class
typedef struct {
  int unsigned flits;
  bit          data;
} slot_packet_t;

typedef enum int unsigned {
  SLOT_EVENT_FENCE,
  SLOT_EVENT_RELEASE,
  SLOT_EVENT_WEIGHT,
  SLOT_EVENT_STOP,
  SLOT_EVENT_BOUND
} slot_event_e;

// A change of one class, applied once the given number of choices is made
typedef struct {
  longint unsigned after;
  int unsigned     class_index;
  slot_event_e     kind;
  int unsigned     value;
} slot_event_t;

// ============================================================================
// Model
// ============================================================================

// Every class that is backlogged is taken to be eligible when the round
// robin visits it, or eligible or held when it is bound, and the SCAN queue
// never runs dry while one is, so the model has no empty slot and no slip. Host CTRL packets take no slot and
// are left out.
class hw_ref_slot;

  int unsigned     clusters;
  int unsigned     host_class;
  int unsigned     slot_length;

  int unsigned     weight   [SlotClasses];
  int unsigned     deficit  [SlotClasses];
  bit              active   [SlotClasses];
  bit              endless  [SlotClasses];
  bit              bound    [SlotClasses];
  slot_packet_t    template [SlotClasses];
  slot_packet_t    waiting  [SlotClasses][$];

  // Position of the round robin
  int              position;
  bit              quantum_added;
  bit              arrived_idle;

  longint unsigned choices;
  longint unsigned decisions;
  slot_event_t     events   [$];
  slot_ref_t       slots    [$];

  function new(int unsigned clusters, int unsigned slot_length);
    this.clusters    = clusters;
    this.host_class  = clusters;
    this.slot_length = slot_length;
    for (int c = 0; c < int'(SlotClasses); c++) begin
      weight[c]   = 1;
      deficit[c]  = 0;
      active[c]   = 1'b1;
      endless[c]  = 1'b0;
      bound[c]    = 1'b0;
      template[c] = '{flits: 0, data: 1'b0};
      waiting[c].delete();
    end
    position      = -1;
    quantum_added = 1'b0;
    arrived_idle  = 1'b0;
    choices       = 0;
    decisions     = 0;
    events.delete();
    slots.delete();
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function void set_weight(int unsigned class_index, int unsigned value);
    weight[class_index] = value;
  endfunction

  function void add_packets(int unsigned class_index, int unsigned count, int unsigned flits,
                            bit data);
    repeat (count) waiting[class_index].push_back('{flits: flits, data: data});
  endfunction

  // Backlogged with copies of one packet until a stop event
  function void set_endless(int unsigned class_index, int unsigned flits, bit data);
    endless[class_index]  = 1'b1;
    template[class_index] = '{flits: flits, data: data};
  endfunction

  // A class that may be held at any slot of its turn, for want of a SCAN
  // credit or answer room, and keeps its turn. The model cannot tell a held
  // slot from a packet, so it is given endless 9-flit packets, for which
  // both cost the same 9 flits.
  function void set_bound(int unsigned class_index, bit value);
    bound[class_index] = value;
  endfunction

  // Events are kept in the order of their choice counts
  function void add_event(longint unsigned after, int unsigned class_index, slot_event_e kind,
                          int unsigned value = 0);
    slot_event_t item;
    int          place;
    item  = '{after: after, class_index: class_index, kind: kind, value: value};
    place = events.size();
    while (place > 0 && events[place-1].after > after) place--;
    events.insert(place, item);
  endfunction

  // Start of a turn: the class at the position with its quantum just added
  function void begin_turn(int unsigned class_index);
    position               = int'(class_index);
    quantum_added          = 1'b1;
    arrived_idle           = idle(class_index);
    deficit[class_index]   = quantum(class_index);
  endfunction

  // ==========================================================================
  // Class state
  // ==========================================================================

  function int unsigned quantum(int unsigned class_index);
    return SlotQuantumFlits * weight[class_index];
  endfunction

  function bit backlogged(int unsigned class_index);
    return endless[class_index] || waiting[class_index].size() != 0;
  endfunction

  // A cluster that is DRAINING or FENCED. The host class is never idle.
  function bit idle(int unsigned class_index);
    return class_index != host_class && !active[class_index];
  endfunction

  function bit eligible(int unsigned class_index);
    return (class_index == host_class || active[class_index]) && backlogged(class_index);
  endfunction

  function slot_packet_t next_packet(int unsigned class_index);
    if (waiting[class_index].size() != 0) return waiting[class_index][0];
    return template[class_index];
  endfunction

  // Quantum added, with at most the carry kept from before
  function void add_quantum(int unsigned class_index);
    if (deficit[class_index] > SlotCarryFlits) deficit[class_index] = SlotCarryFlits;
    deficit[class_index] += quantum(class_index);
  endfunction

  function void apply_events();
    while (events.size() != 0 && events[0].after <= choices) begin
      case (events[0].kind)
        SLOT_EVENT_FENCE:   active[events[0].class_index] = 1'b0;
        SLOT_EVENT_RELEASE: active[events[0].class_index] = 1'b1;
        SLOT_EVENT_WEIGHT:  weight[events[0].class_index] = events[0].value;
        SLOT_EVENT_BOUND:   bound[events[0].class_index] = events[0].value != 0;
        default: begin
          endless[events[0].class_index] = 1'b0;
          waiting[events[0].class_index].delete();
        end
      endcase
      void'(events.pop_front());
    end
  endfunction

  // ==========================================================================
  // Decisions
  // ==========================================================================

  // One decision of the round robin. Returns 0 when nothing can change.
  function bit decide();
    slot_packet_t packet;
    int unsigned  here;
    apply_events();
    decisions++;
    if (position >= 0 && quantum_added) begin
      here = int'(position);

      // Idle slot run of a class that was idle on arrival
      if (arrived_idle && idle(here)) begin
        for (int unsigned s = 0; s < weight[here]; s++) begin
          slots.push_back('{owner: int'(here), idle: 1'b1, open: 1'b0, flits: 0, payload: 0});
        end
        deficit[here] = 0;
        arrived_idle  = 1'b0;
        choices++;
        return 1'b1;
      end

      // Serve a packet, or for a bound class a packet or a held slot
      if (eligible(here)) begin
        packet = next_packet(here);
        if (deficit[here] >= packet.flits && (!bound[here] || deficit[here] >= SlotHeldFlits)) begin
          if (waiting[here].size() != 0 && !bound[here]) void'(waiting[here].pop_front());
          deficit[here] -= packet.flits;
          slots.push_back('{owner: int'(here), idle: 1'b0, open: bound[here],
                            flits: packet.flits, payload: packet.data ? packet.flits - 1 : 0});
          choices++;
          return 1'b1;
        end
      end
    end
    return move();
  endfunction

  // Next class in index order, wrapping, that is eligible or idle. The class
  // at the position is found last.
  function bit move();
    int start;
    int target;
    int index;
    start  = (position < 0) ? int'(clusters) : position;
    target = -1;
    for (int step = 1; step <= int'(clusters) + 1 && target < 0; step++) begin
      index = (start + step) % (int'(clusters) + 1);
      if (eligible(index) || idle(index)) target = index;
    end
    if (target < 0) return 1'b0;

    // Class left, then the classes passed on the way
    if (position >= 0 && !backlogged(position)) deficit[position] = 0;
    for (int step = 1; step < int'(clusters) + 1; step++) begin
      index = (start + step) % (int'(clusters) + 1);
      if (index == target) break;
      if (backlogged(index)) add_quantum(index);
      else deficit[index] = 0;
    end

    position      = target;
    quantum_added = 1'b1;
    arrived_idle  = idle(target);
    add_quantum(target);
    return 1'b1;
  endfunction

  // Decisions until the model holds the given number of slots
  function void run(int unsigned count);
    longint unsigned limit;
    limit = decisions + 64 * longint'(count + 1) * (clusters + 1);
    while (slots.size() < count && decisions < limit) begin
      if (!decide()) break;
    end
  endfunction

  // ==========================================================================
  // Results
  // ==========================================================================

  // Payload of the slots that are not open
  function int unsigned payload_of(int unsigned first, int unsigned count);
    int unsigned total;
    total = 0;
    for (int unsigned s = first; s < first + count && s < slots.size(); s++) begin
      if (!slots[s].open) total += slots[s].payload;
    end
    return total;
  endfunction

  // Slots charged to one class, filled, idle or open
  function int unsigned slots_of(int unsigned class_index, int unsigned first,
                                 int unsigned count);
    int unsigned total;
    total = 0;
    for (int unsigned s = first; s < first + count && s < slots.size(); s++) begin
      if (slots[s].owner == int'(class_index)) total++;
    end
    return total;
  endfunction

  function string slot_text(int unsigned index);
    if (index >= slots.size()) return "none";
    if (slots[index].owner < 0) return "empty";
    if (slots[index].idle) return $sformatf("idle %0d", slots[index].owner);
    if (slots[index].open) return $sformatf("%0d or idle", slots[index].owner);
    return $sformatf("%0d", slots[index].owner);
  endfunction

endclass
