// ============================================================================
// hw_rtr_tb_pkg.sv  Router testbench packets, scoreboard and controls
// ============================================================================

package hw_rtr_tb_pkg;

  import hw_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned MaxRouters = MaxClusters;
  localparam int unsigned MaxEndpoints = MaxClusters + 2;
  localparam int unsigned NumFlows = MaxEndpoints * MaxEndpoints * NumVnets;
  localparam int unsigned MaxLinks = MaxRouters * NumPorts * 2;
  localparam int unsigned ErrorLimit = 100;

  // ==========================================================================
  // Packets
  // ==========================================================================

  typedef struct packed {
    logic [31:0]               id;
    vnet_e                     vnet;
    logic [LengthWidth-1:0]    len;
    logic [MaxPacketFlits-1:0] err;
    // Input VCs the source may use, bit per VC of the virtual network
    logic [VcsPerVnet-1:0]     vc_mask;
    // Idle cycles ahead of each flit after the head
    logic [7:0]                gap;
    logic [PayloadWidth-1:0]   head;
  } packet_t;

  // Expected record of a packet in flight
  typedef struct packed {
    packet_t     packet;
    int unsigned source;
    int unsigned flow_key;
    longint      sent_cycle;
  } record_t;

  // Receive state of one VC at a sink
  typedef struct packed {
    logic        open;
    logic [31:0] id;
    int unsigned index;
  } rx_state_t;

  // ==========================================================================
  // Shared state
  // ==========================================================================

  int unsigned mesh_x = 4;
  int unsigned mesh_y = 4;
  longint cycle = 0;
  string test_name = "none";

  int unsigned error_count = 0;
  string first_error = "";

  // Source controls
  packet_t send_queue[MaxEndpoints][NumVnets][$];
  int unsigned source_idle_pct[MaxEndpoints];
  logic source_busy[MaxEndpoints];

  // Sink controls
  int unsigned sink_drain_pct[MaxEndpoints];
  logic [NumVcs-1:0] sink_hold[MaxEndpoints];

  // Scoreboard
  record_t in_flight[int unsigned];
  int unsigned flow_order[NumFlows][$];
  rx_state_t rx_state[MaxEndpoints][NumVcs];
  int unsigned packets_sent = 0;
  int unsigned packets_delivered = 0;
  int unsigned vnet_delivered[NumVnets];
  int unsigned flits_delivered = 0;
  int unsigned next_id = 1;

  // Delivery log of the latest packets, for the directed tests
  longint head_arrival[int unsigned];
  longint tail_arrival[int unsigned];
  longint head_departure[int unsigned];
  longint flit_departure[int unsigned][$];

  // Link monitors
  int link_outstanding[MaxLinks][NumVcs];
  logic link_open[MaxLinks][NumVcs];
  int unsigned link_flits[MaxLinks];
  longint link_first_flit[MaxLinks];
  longint link_last_flit[MaxLinks];
  longint link_first_credit[MaxLinks];
  longint link_last_credit[MaxLinks];
  logic link_valid_now[MaxLinks];
  logic [31:0] link_packet[MaxLinks][NumVcs];
  int unsigned trace_id = 0;
  int trace_link = -1;

  // ==========================================================================
  // Errors
  // ==========================================================================

  function automatic void tb_error(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    if (error_count <= ErrorLimit) begin
      $error("[%0d] %s", cycle, message);
    end
  endfunction

  // ==========================================================================
  // Endpoints and links
  // ==========================================================================

  function automatic int unsigned num_routers();
    return mesh_x * mesh_y;
  endfunction

  function automatic int unsigned num_endpoints();
    return mesh_x * mesh_y + 2;
  endfunction

  function automatic int unsigned ctrl_index();
    return mesh_x * mesh_y;
  endfunction

  function automatic int unsigned alloc_index();
    return mesh_x * mesh_y + 1;
  endfunction

  function automatic endpoint_t endpoint_of(int unsigned index);
    endpoint_t endpoint;
    if (index == ctrl_index()) begin
      endpoint = '{x: '0, y: '0, port: EP_CTRL};
    end else if (index == alloc_index()) begin
      endpoint = '{x: '0, y: '0, port: EP_ALLOC};
    end else begin
      endpoint.x    = CoordWidth'(index % mesh_x);
      endpoint.y    = CoordWidth'(index / mesh_x);
      endpoint.port = EP_CLUSTER;
    end
    return endpoint;
  endfunction

  // Returns MaxEndpoints for an address that names no endpoint
  function automatic int unsigned index_of(endpoint_t endpoint);
    if (endpoint.x >= mesh_x || endpoint.y >= mesh_y) return MaxEndpoints;
    case (endpoint.port)
      EP_CLUSTER: return endpoint.y * mesh_x + endpoint.x;
      EP_CTRL:    return (endpoint.x == 0 && endpoint.y == 0) ? ctrl_index() : MaxEndpoints;
      EP_ALLOC:   return (endpoint.x == 0 && endpoint.y == 0) ? alloc_index() : MaxEndpoints;
      default:    return MaxEndpoints;
    endcase
  endfunction

  function automatic string endpoint_name(endpoint_t endpoint);
    string port_name;
    case (endpoint.port)
      EP_CLUSTER: port_name = "cluster";
      EP_CTRL:    port_name = "ctrl";
      EP_ALLOC:   port_name = "alloc";
      default:    port_name = "none";
    endcase
    return $sformatf("(%0d,%0d,%s)", endpoint.x, endpoint.y, port_name);
  endfunction

  function automatic int unsigned flow_of(int unsigned source, int unsigned destination,
                                          vnet_e vnet);
    return (source * MaxEndpoints + destination) * NumVnets + int'(vnet);
  endfunction

  function automatic int unsigned link_of(int unsigned router, int unsigned port, bit is_output);
    return (router * NumPorts + port) * 2 + int'(is_output);
  endfunction

  // XY route of the plan, as seen at router (x, y)
  function automatic port_e route_of(int unsigned x, int unsigned y, endpoint_t destination);
    if (destination.x > x) return PORT_EAST;
    if (destination.x < x) return PORT_WEST;
    if (destination.y > y) return PORT_NORTH;
    if (destination.y < y) return PORT_SOUTH;
    case (destination.port)
      EP_CTRL:  return PORT_WEST;
      EP_ALLOC: return PORT_SOUTH;
      default:  return PORT_LOCAL;
    endcase
  endfunction

  function automatic int unsigned hops_between(endpoint_t source, endpoint_t destination);
    int dx;
    int dy;
    dx = int'(destination.x) - int'(source.x);
    dy = int'(destination.y) - int'(source.y);
    return ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy) + 1;
  endfunction

  // ==========================================================================
  // Flit contents
  // ==========================================================================

  function automatic logic [PayloadWidth-1:0] body_payload(logic [31:0] id, int unsigned index);
    logic [31:0] mix;
    mix = (id * 32'h9E37_79B9) ^ (32'(index) * 32'h85EB_CA6B) ^ 32'hC2B2_AE35;
    return {id ^ {4'(index), 28'h5A3_C96E}, mix};
  endfunction

  function automatic flit_type_e type_of(int unsigned index, int unsigned len);
    if (len == 1) return FLIT_HEADTAIL;
    if (index == 0) return FLIT_HEAD;
    if (index == len - 1) return FLIT_TAIL;
    return FLIT_BODY;
  endfunction

  function automatic flit_t make_flit(packet_t packet, int unsigned index, logic vc);
    flit_t flit;
    flit.ctrl.ftype = type_of(index, packet.len);
    flit.ctrl.vnet  = packet.vnet;
    flit.ctrl.vc    = vc;
    flit.ctrl.err   = packet.err[index];
    flit.ctrl.spare = '0;
    flit.payload    = (index == 0) ? packet.head : body_payload(packet.id, index);
    return flit;
  endfunction

  // The router owns the lookahead field, so it is left out of the comparison
  function automatic logic [PayloadWidth-1:0] head_compare_mask();
    head_t mask;
    mask         = '1;
    mask.la_port = port_e'('0);
    return mask;
  endfunction

  // ==========================================================================
  // Packet construction
  // ==========================================================================

  function automatic packet_t new_packet(int unsigned source, int unsigned destination, vnet_e vnet,
                                         int unsigned len);
    packet_t packet;
    head_t   head;
    head.dst       = endpoint_of(destination);
    head.src       = endpoint_of(source);
    head.mtype     = msg_type_e'($urandom_range(31));
    head.len       = LengthWidth'(len);
    head.tag       = TagWidth'($urandom);
    head.la_port   = PORT_LOCAL;
    head.fields    = next_id;
    packet.id      = next_id;
    packet.vnet    = vnet;
    packet.len     = LengthWidth'(len);
    packet.err     = MaxPacketFlits'($urandom);
    packet.vc_mask = '1;
    packet.gap     = '0;
    packet.head    = head;
    next_id++;
    return packet;
  endfunction

  function automatic void queue_packet(int unsigned source, packet_t packet);
    send_queue[source][packet.vnet].push_back(packet);
  endfunction

  function automatic int unsigned queued_packets();
    int unsigned total;
    total = 0;
    for (int e = 0; e < MaxEndpoints; e++) begin
      for (int v = 0; v < NumVnets; v++) total += send_queue[e][v].size();
    end
    return total;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // Every entry is cleared, also those of endpoints and links that the mesh size leaves out, so that
  // nothing depends on the simulator's start values
  function automatic void clear_all();
    for (int l = 0; l < MaxLinks; l++) begin
      for (int c = 0; c < NumVcs; c++) begin
        link_outstanding[l][c] = 0;
        link_open[l][c]        = 1'b0;
      end
    end
    for (int e = 0; e < MaxEndpoints; e++) begin
      source_busy[e] = 1'b0;
      for (int v = 0; v < NumVnets; v++) send_queue[e][v].delete();
      for (int c = 0; c < NumVcs; c++) rx_state[e][c] = '0;
    end
    for (int f = 0; f < NumFlows; f++) flow_order[f].delete();
    in_flight.delete();
  endfunction

  function automatic void note_sent(int unsigned source, packet_t packet);
    record_t record;
    head_t head;
    int unsigned destination;
    head                 = packet.head;
    destination          = index_of(head.dst);
    record.packet        = packet;
    record.source        = source;
    record.flow_key      = flow_of(source, destination, packet.vnet);
    record.sent_cycle    = cycle + 1;
    in_flight[packet.id] = record;
    flow_order[record.flow_key].push_back(packet.id);
    head_departure[packet.id] = cycle + 1;
    packets_sent++;
  endfunction

  // Sources drive after the edge, so a flit is stamped with the edge that samples it
  function automatic void note_flit_sent(packet_t packet);
    flit_departure[packet.id].push_back(cycle + 1);
  endfunction

  function automatic void remove_from_flow(int unsigned flow, int unsigned id);
    for (int i = 0; i < flow_order[flow].size(); i++) begin
      if (flow_order[flow][i] == id) begin
        flow_order[flow].delete(i);
        return;
      end
    end
  endfunction

  function automatic string flit_text(flit_t flit);
    string text;
    text = $sformatf("type %0d vnet %0d err %0d", flit.ctrl.ftype, flit.ctrl.vnet, flit.ctrl.err);
    return $sformatf("%s payload %h", text, flit.payload);
  endfunction

  function automatic void check_flit(int unsigned sink, record_t record, int unsigned index,
                                     flit_t flit);
    flit_t expected;
    logic [PayloadWidth-1:0] mask;
    string where;
    string seen;
    string wanted;
    expected = make_flit(record.packet, index, flit.ctrl.vc);
    mask = (index == 0) ? head_compare_mask() : '1;
    if (flit.ctrl.ftype != expected.ctrl.ftype || flit.ctrl.vnet != expected.ctrl.vnet ||
        flit.ctrl.err != expected.ctrl.err ||
        (flit.payload & mask) != (expected.payload & mask)) begin
      where  = endpoint_name(endpoint_of(sink));
      seen   = flit_text(flit);
      wanted = flit_text(expected);
      tb_error($sformatf(
               "packet %0d flit %0d at %s: got %s, expected %s",
               record.packet.id,
               index,
               where,
               seen,
               wanted
               ));
    end
  endfunction

  function automatic void complete(int unsigned id);
    tail_arrival[id] = cycle;
    vnet_delivered[in_flight[id].packet.vnet]++;
    in_flight.delete(id);
    packets_delivered++;
  endfunction

  // One flit arriving at a sink, checked on arrival
  function automatic void note_received(int unsigned sink, flit_t flit);
    int unsigned vc;
    head_t       head;
    record_t     record;
    int unsigned id;
    int unsigned len;
    int unsigned oldest;
    string       where;
    string       source;
    string       destination;
    vc = {flit.ctrl.vnet, flit.ctrl.vc};
    where = endpoint_name(endpoint_of(sink));
    flits_delivered++;

    if (flit.ctrl.ftype == FLIT_HEAD || flit.ctrl.ftype == FLIT_HEADTAIL) begin
      head = flit.payload;
      id   = head.fields;
      if (rx_state[sink][vc].open) begin
        oldest = rx_state[sink][vc].id;
        tb_error($sformatf("%s VC %0d: head of packet %0d inside packet %0d", where, vc, id, oldest
                 ));
      end
      rx_state[sink][vc] = '0;
      if (head.dst != endpoint_of(sink)) begin
        destination = endpoint_name(head.dst);
        tb_error($sformatf("packet %0d for %s delivered at %s", id, destination, where));
      end
      if (!in_flight.exists(id)) begin
        tb_error($sformatf("%s VC %0d: head of unknown or delivered packet %0d", where, vc, id));
        return;
      end
      record = in_flight[id];
      check_flit(sink, record, 0, flit);

      // Order per source, destination and virtual network
      if (flow_order[record.flow_key].size() == 0 || flow_order[record.flow_key][0] != id) begin
        oldest = (flow_order[record.flow_key].size() == 0) ? 0 : flow_order[record.flow_key][0];
        source = endpoint_name(endpoint_of(record.source));
        tb_error($sformatf(
                 "order: packet %0d from %s to %s vnet %0d ahead of packet %0d",
                 id,
                 source,
                 where,
                 record.packet.vnet,
                 oldest
                 ));
      end
      remove_from_flow(record.flow_key, id);
      head_arrival[id] = cycle;

      if (flit.ctrl.ftype == FLIT_HEADTAIL) begin
        if (record.packet.len != 1) begin
          tb_error($sformatf("packet %0d of %0d flits ended at its head", id, record.packet.len));
        end
        complete(id);
      end else begin
        rx_state[sink][vc] = '{open: 1'b1, id: id, index: 1};
      end
      return;
    end

    if (!rx_state[sink][vc].open) begin
      destination = flit.ctrl.ftype.name();
      tb_error($sformatf("%s VC %0d: %s flit outside a packet", where, vc, destination));
      return;
    end
    id = rx_state[sink][vc].id;
    if (!in_flight.exists(id)) begin
      tb_error($sformatf("%s VC %0d: flit of packet %0d with no record", where, vc, id));
      rx_state[sink][vc] = '0;
      return;
    end
    record = in_flight[id];
    len = record.packet.len;
    if (rx_state[sink][vc].index >= len) begin
      tb_error($sformatf("packet %0d longer than %0d flits", id, len));
      rx_state[sink][vc] = '0;
      return;
    end
    check_flit(sink, record, rx_state[sink][vc].index, flit);
    rx_state[sink][vc].index++;
    if (flit.ctrl.ftype == FLIT_TAIL) begin
      if (rx_state[sink][vc].index != len) begin
        tb_error($sformatf(
                 "packet %0d of %0d flits ended after %0d", id, len, rx_state[sink][vc].index));
      end
      rx_state[sink][vc] = '0;
      complete(id);
    end
  endfunction

  // ==========================================================================
  // Traffic controls
  // ==========================================================================

  function automatic void set_backpressure(int unsigned drain_pct, int unsigned idle_pct);
    for (int e = 0; e < MaxEndpoints; e++) begin
      sink_drain_pct[e]  = drain_pct;
      source_idle_pct[e] = idle_pct;
      sink_hold[e]       = '0;
    end
  endfunction

  function automatic void randomize_backpressure();
    for (int e = 0; e < MaxEndpoints; e++) begin
      sink_drain_pct[e]  = $urandom_range(100, 20);
      source_idle_pct[e] = $urandom_range(80, 0);
      sink_hold[e]       = '0;
      if ($urandom_range(9) == 0) sink_hold[e] = NumVcs'($urandom);
    end
  endfunction

  function automatic int unsigned sources_busy();
    int unsigned busy;
    busy = 0;
    for (int e = 0; e < MaxEndpoints; e++) busy += int'(source_busy[e]);
    return busy;
  endfunction

  function automatic int unsigned links_busy();
    int unsigned busy;
    busy = 0;
    for (int l = 0; l < MaxLinks; l++) begin
      for (int c = 0; c < NumVcs; c++) begin
        if (link_outstanding[l][c] != 0 || link_open[l][c]) busy++;
      end
    end
    return busy;
  endfunction

  function automatic void clear_links();
    for (int l = 0; l < MaxLinks; l++) begin
      link_flits[l]        = 0;
      link_first_flit[l]   = -1;
      link_last_flit[l]    = -1;
      link_first_credit[l] = -1;
      link_last_credit[l]  = -1;
    end
  endfunction

endpackage
