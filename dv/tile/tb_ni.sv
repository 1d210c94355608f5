// ============================================================================
// tb_ni.sv  Network interface unit testbench
// ============================================================================

module tb_ni #(
    parameter bit HubMode = 1'b0
);

  import hw_pkg::*;
  import hw_reg_pkg::*;

  localparam string TestName = HubMode ? "tb_ni_hub" : "tb_ni";
  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [1:0] TileX = 2'd1;
  localparam logic [1:0] TileY = 2'd1;
  localparam logic [3:0] TileCluster = 4'd3;
  localparam ep_port_e TilePort = HubMode ? EP_CTRL : EP_CLUSTER;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  link_flit_t                  link_in;
  link_credit_t                link_credit_out;
  link_la_t                    link_la_out;
  link_flit_t                  link_out;
  link_credit_t                link_credit_in;
  logic                        rx_valid        [NumVnets];
  logic                        rx_ready        [NumVnets];
  pkt_flit_t                   rx_flit         [NumVnets];
  logic                        tx_valid        [NumVnets];
  logic                        tx_ready        [NumVnets];
  pkt_flit_t                   tx_flit         [NumVnets];
  logic                        cmd_valid       [NumUnits];
  logic                        cmd_ready       [NumUnits];
  cmd_t                        cmd;
  logic                        msg_valid       [NumUnits];
  logic                        msg_ready       [NumUnits];
  msg_t                        msg             [NumUnits];
  logic                        scan_release;
  reg_req_t                    reg_req;
  reg_rsp_t                    reg_rsp         [NumUnits];
  logic                        fence;
  logic                        pwr_ok;
  logic                        abort;

  logic         [NumVnets-1:0] rx_valid_bus;
  logic         [NumVnets-1:0] rx_ready_bus;
  pkt_flit_t    [NumVnets-1:0] rx_flit_bus;
  logic         [NumVnets-1:0] tx_valid_bus;
  logic         [NumVnets-1:0] tx_ready_bus;
  pkt_flit_t    [NumVnets-1:0] tx_flit_bus;
  logic         [NumUnits-1:0] cmd_valid_bus;
  logic         [NumUnits-1:0] cmd_ready_bus;
  logic         [NumUnits-1:0] msg_valid_bus;
  logic         [NumUnits-1:0] msg_ready_bus;
  msg_t         [NumUnits-1:0] msg_bus;
  reg_rsp_t     [NumUnits-1:0] reg_rsp_bus;

  for (genvar i = 0; i < NumVnets; i++) begin : g_stream
    assign rx_valid[i]     = rx_valid_bus[i];
    assign rx_flit[i]      = rx_flit_bus[i];
    assign rx_ready_bus[i] = rx_ready[i];
    assign tx_ready[i]     = tx_ready_bus[i];
    assign tx_valid_bus[i] = tx_valid[i];
    assign tx_flit_bus[i]  = tx_flit[i];
  end

  for (genvar i = 0; i < NumUnits; i++) begin : g_unit
    assign cmd_valid[i]     = cmd_valid_bus[i];
    assign cmd_ready_bus[i] = cmd_ready[i];
    assign msg_ready[i]     = msg_ready_bus[i];
    assign msg_valid_bus[i] = msg_valid[i];
    assign msg_bus[i]       = msg[i];
    assign reg_rsp_bus[i]   = reg_rsp[i];
  end

  hw_ni #(
      .HubMode(HubMode),
      .EpPort (TilePort)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .x_i           (TileX),
      .y_i           (TileY),
      .cluster_i     (TileCluster),
      .link_la_i     ('0),
      .link_in_i     (link_in),
      .link_credit_o (link_credit_out),
      .link_la_o     (link_la_out),
      .link_out_o    (link_out),
      .link_credit_i (link_credit_in),
      .rx_valid_o    (rx_valid_bus),
      .rx_ready_i    (rx_ready_bus),
      .rx_flit_o     (rx_flit_bus),
      .tx_valid_i    (tx_valid_bus),
      .tx_ready_o    (tx_ready_bus),
      .tx_flit_i     (tx_flit_bus),
      .cmd_valid_o   (cmd_valid_bus),
      .cmd_ready_i   (cmd_ready_bus),
      .cmd_o         (cmd),
      .msg_valid_i   (msg_valid_bus),
      .msg_ready_o   (msg_ready_bus),
      .msg_i         (msg_bus),
      .scan_release_i(scan_release),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp_bus),
      .fence_i       (fence),
      .pwr_ok_i      (pwr_ok),
      .abort_o       (abort)
  );

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  int unsigned     failures = 0;
  string           test_name = "default";
  string           phase = "start";
  longint unsigned cycle = 0;

  // The first failure ends the test, so its line is the final one in both simulators
  function automatic void fail(string reason);
    failures++;
    if (failures > 1) return;
    $display("FAIL %s: %s: %s", TestName, phase, reason);
    $error("%s: %s", phase, reason);
    $finish;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail("watchdog expired");
  end

  // ==========================================================================
  // Packets
  // ==========================================================================

  // A packet can hold its flits from index hold_at on until hold_release, and
  // can signal fence_head in the cycle its head is sent. A packet marked sink
  // is expected to be sunk, and a CTRL one answered with sink_status, whatever
  // the fence state when its head is sent.
  class ni_packet;
    vnet_e                              vnet;
    logic            [PayloadWidth-1:0] flits          [$];
    longint unsigned                    cycle;
    int unsigned                        hold_at             = 0;
    bit                                 fence_with_head     = 1'b0;
    bit                                 sink                = 1'b0;
    status_e                            sink_status         = STATUS_FENCED;
  endclass

  localparam endpoint_t CtrlEp = '{x: 2'd0, y: 2'd0, port: EP_CTRL};
  localparam endpoint_t TileEp = '{x: TileX, y: TileY, port: TilePort};

  function automatic logic [PayloadWidth-1:0] make_head(
      msg_type_e mtype, int unsigned length, logic [TagWidth-1:0] tag,
      logic [FieldsWidth-1:0] fields, endpoint_t dst = TileEp, endpoint_t src = CtrlEp);
    head_t head;
    head        = '0;
    head.dst    = dst;
    head.src    = src;
    head.mtype  = mtype;
    head.len    = LengthWidth'(length);
    head.tag    = tag;
    head.fields = fields;
    return head;
  endfunction

  function automatic ni_packet make_packet(vnet_e vnet, msg_type_e mtype, int unsigned length,
                                           logic [TagWidth-1:0] tag,
                                           logic [FieldsWidth-1:0] fields);
    ni_packet packet;
    packet      = new();
    packet.vnet = vnet;
    packet.flits.push_back(make_head(mtype, length, tag, fields));
    for (int i = 1; i < length; i++) packet.flits.push_back({$urandom, $urandom});
    return packet;
  endfunction

  function automatic bit same_packet(ni_packet a, ni_packet b);
    if (a.vnet != b.vnet || a.flits.size() != b.flits.size()) return 1'b0;
    foreach (a.flits[i]) if (a.flits[i] != b.flits[i]) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Controller and credit state
  // ==========================================================================

  int                 ctrl_credits;
  int                 scan_credits;
  msg_t               expect_answer     [       $];
  logic        [31:0] model_regs        [NumUnits] [64];
  logic        [31:0] model_scratch;
  int unsigned        model_unknown;
  bit                 fenced_expect;
  bit                 power_only;
  int unsigned        credits_seen_ctrl;
  int unsigned        credits_seen_scan;
  int unsigned        ctrl_sent;
  int unsigned        scan_sent;

  typedef struct {
    msg_t            message;
    longint unsigned cycle;
  } handed_t;

  handed_t         handed                  [NumUnits] [$];
  longint unsigned unreceived_cycles       [       $];
  longint unsigned scan_due                [       $];
  longint unsigned ctrl_due                [       $];
  bit              ctrl_order_check = 1'b0;
  bit              scan_order_check = 1'b1;

  // Fence state of the tests
  typedef struct {
    cmd_t    command;
    unit_e   unit;
    status_e status;
  } either_t;

  either_t     either_cmds          [$];
  int unsigned either_handed = 0;
  int unsigned either_answered = 0;
  event        fence_head;
  bit          scan_snapshot = 1'b0;
  bit          hold_release = 1'b1;
  int unsigned sunk_expected = 0;

  // A command queued when the fence started may reach its unit or be answered
  // by the NI, exactly once either way
  function automatic bit take_either(cmd_t command, unit_e unit);
    foreach (either_cmds[i]) begin
      if (either_cmds[i].unit == unit && either_cmds[i].command == command) begin
        either_cmds.delete(i);
        either_handed++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Router side, inbound: the testbench spends the NI's buffer credits
  // ==========================================================================

  ni_packet    vc_queue                 [  NumVcs] [$];
  ni_packet    vc_current               [  NumVcs];
  int unsigned vc_index                 [  NumVcs];
  int          in_credits               [  NumVcs];
  int unsigned in_rr;
  int unsigned link_valid_percent = 100;
  ni_packet    expect_rx                [NumVnets] [$];

  // Expectations of a CTRL packet are fixed in the order the heads leave
  function automatic void head_sent(ni_packet packet);
    if (!HubMode && packet.vnet == VNET_SCAN && (fenced_expect || packet.sink)) begin
      return;
    end else if (HubMode || packet.vnet == VNET_SCAN || packet.vnet == VNET_RSP) begin
      expect_rx[packet.vnet].push_back(packet);
    end else if (packet.vnet == VNET_CTRL) begin
      ctrl_command(packet);
    end
  endfunction

  task automatic reset_inbound();
    foreach (vc_queue[v]) vc_queue[v].delete();
    foreach (vc_current[v]) vc_current[v] = null;
    foreach (in_credits[v]) in_credits[v] = VcDepth;
    foreach (expect_rx[v]) expect_rx[v].delete();
    in_rr = 0;
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      link_in.valid <= 1'b0;
      if (link_credit_out.valid) fail("link_credit_o valid in reset");
    end else begin
      int picked;
      if (link_credit_out.valid) begin
        in_credits[link_credit_out.vc]++;
        if (in_credits[link_credit_out.vc] > VcDepth) begin
          fail($sformatf(
               "credit for VC %0d beyond its %0d buffer entries", link_credit_out.vc, VcDepth));
        end
      end
      picked = -1;
      if ($urandom_range(99) < link_valid_percent) begin
        for (int k = 0; k < NumVcs && picked < 0; k++) begin
          int v;
          v = (in_rr + k) % NumVcs;
          if (vc_current[v] != null && in_credits[v] > 0 && !vc_held(v)) picked = v;
          else if (vc_current[v] == null && vc_queue[v].size() != 0 && in_credits[v] == VcDepth)
            picked = v;
        end
      end
      if (picked >= 0) begin
        flit_t flit;
        int    v;
        v = picked;
        in_rr = (v + 1) % NumVcs;
        if (vc_current[v] == null) begin
          vc_current[v] = vc_queue[v].pop_front();
          vc_index[v]   = 0;
          head_sent(vc_current[v]);
          if (vc_current[v].fence_with_head)->fence_head;
        end
        flit = '0;
        flit.payload = vc_current[v].flits[vc_index[v]];
        flit.ctrl.vnet = vnet_e'(v / VcsPerVnet);
        flit.ctrl.vc = 1'(v % VcsPerVnet);
        flit.ctrl.ftype = flit_type_e'({
          vc_index[v] == vc_current[v].flits.size() - 1, vc_index[v] == 0
        });
        link_in.valid <= 1'b1;
        link_in.flit  <= flit;
        in_credits[v]--;
        vc_index[v]++;
        if (vc_index[v] == vc_current[v].flits.size()) vc_current[v] = null;
      end else begin
        link_in.valid <= 1'b0;
        link_in.flit  <= flit_t'({$urandom, $urandom, $urandom});
      end
    end
  end

  function automatic bit vc_held(int unsigned v);
    return vc_current[v] != null && vc_current[v].hold_at != 0 && !hold_release &&
           vc_index[v] >= vc_current[v].hold_at;
  endfunction

  function automatic int unsigned pick_vc(vnet_e vnet);
    return vnet * VcsPerVnet + $urandom_range(VcsPerVnet - 1);
  endfunction

  // ==========================================================================
  // Router side, outbound: flits from the NI under the credits returned here
  // ==========================================================================

  int          out_credits                 [  NumVcs];
  ni_packet    out_assembly                [  NumVcs];
  int unsigned credit_delay                [       $];
  int unsigned credit_vc                   [       $];
  int unsigned credit_return_percent = 100;
  bit          credit_hold = 1'b0;
  bit          credit_hold_vc              [  NumVcs];
  ni_packet    link_packets                [NumVnets] [$];
  ni_packet    link_expect                 [  NumVcs];

  task automatic reset_outbound();
    foreach (out_credits[v]) out_credits[v] = VcDepth;
    foreach (out_assembly[v]) out_assembly[v] = null;
    foreach (link_expect[v]) link_expect[v] = null;
    foreach (credit_hold_vc[v]) credit_hold_vc[v] = 1'b0;
    credit_vc.delete();
    foreach (link_packets[v]) link_packets[v].delete();
  endtask

  // Lookahead of the cycle before, which the flit must match
  link_la_t la_prev = '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      link_credit_in <= '0;
      if (link_out.valid) fail("link_out_o valid in reset");
      if (link_la_out.valid) fail("link_la_o valid in reset");
      la_prev = '0;
    end else begin
      if (link_out.valid != la_prev.valid) fail("link_out_o not one cycle behind its lookahead");
      if (link_out.valid && (la_prev.ftype != link_out.flit.ctrl.ftype ||
                             la_prev.vnet != link_out.flit.ctrl.vnet ||
                             la_prev.vc != link_out.flit.ctrl.vc)) begin
        fail("lookahead does not match its flit");
      end
      la_prev = link_la_out;
      if (link_out.valid) begin
        int    v;
        flit_t flit;
        flit = link_out.flit;
        v    = flit.ctrl.vnet * VcsPerVnet + flit.ctrl.vc;
        if (flit.ctrl.err || flit.ctrl.spare != '0) fail("err or spare bits set on link_out_o");
        if (flit.ctrl.ftype[0]) begin
          if (out_assembly[v] != null) fail($sformatf("head on VC %0d inside a packet", v));
          if (out_credits[v] != VcDepth) begin
            fail($sformatf("head on VC %0d before all its credits returned", v));
          end
          out_assembly[v]       = new();
          out_assembly[v].vnet  = flit.ctrl.vnet;
          out_assembly[v].cycle = cycle;
          // Two SCAN packets can be open in hub mode, so each is matched to
          // the client's packets in the order of the heads
          if (HubMode && flit.ctrl.vnet == VNET_SCAN) link_expect[v] = next_scan_expected(flit);
        end else if (out_assembly[v] == null) begin
          fail($sformatf("body flit on VC %0d outside a packet", v));
          out_assembly[v] = new();
        end
        if (out_credits[v] <= 0) fail($sformatf("flit on VC %0d without a credit", v));
        out_credits[v]--;
        out_assembly[v].flits.push_back(flit.payload);
        credit_vc.push_back(v);
        if (flit.ctrl.ftype[1]) begin
          if (HubMode && flit.ctrl.vnet == VNET_SCAN) begin
            hub_scan_packet(out_assembly[v], link_expect[v]);
          end else begin
            outbound_packet(out_assembly[v]);
          end
          out_assembly[v] = null;
        end
      end
      // Credits return in flit order, skipping the VCs held back
      begin
        int pick;
        pick = -1;
        if (!credit_hold && $urandom_range(99) < credit_return_percent) begin
          foreach (credit_vc[i]) if (pick < 0 && !credit_hold_vc[credit_vc[i]]) pick = i;
        end
        if (pick >= 0) begin
          int unsigned v;
          v = credit_vc[pick];
          credit_vc.delete(pick);
          link_credit_in.valid <= 1'b1;
          link_credit_in.vc    <= VcIndexWidth'(v);
          out_credits[v]++;
        end else begin
          link_credit_in <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Hub-mode SCAN buffer model
  // ==========================================================================

  // The model keeps the NI's credit counts of the two SCAN VCs, the open
  // packets oldest first, and the two buffers written in turn. A buffer
  // holds a packet from its head's hand-over until the cycle after its tail
  // is granted. Grants are seen on the lookahead, one cycle late.
  int              model_credit    [VcsPerVnet];
  int unsigned     model_open_vc   [$];
  int unsigned     model_open_buf  [$];
  longint unsigned model_tail_at   [$];
  bit              model_busy      [2];
  int unsigned     model_write_turn;
  int unsigned     model_open_turn;
  bit              model_in_packet;
  longint unsigned model_cycle;
  int unsigned     two_open_cycles;
  int unsigned     younger_grants;
  int unsigned     ctrl_in_gaps;

  task automatic reset_hub_model();
    foreach (model_credit[k]) model_credit[k] = VcDepth;
    model_open_vc.delete();
    model_open_buf.delete();
    model_tail_at.delete();
    foreach (model_busy[b]) model_busy[b] = 1'b0;
    model_write_turn = 0;
    model_open_turn  = 0;
    model_in_packet  = 1'b0;
  endtask

  function automatic bit vc_open(int unsigned vc);
    foreach (model_open_vc[i]) if (model_open_vc[i] == vc) return 1'b1;
    return 1'b0;
  endfunction

  // A SCAN flit could have been granted in cycle g
  function automatic bit scan_could_go(longint unsigned g);
    foreach (model_open_vc[i]) if (model_credit[model_open_vc[i]] > 0) return 1'b1;
    if (model_open_vc.size() >= 2 || model_tail_at.size() == 0 || model_tail_at[0] + 1 > g) begin
      return 1'b0;
    end
    for (int unsigned k = 0; k < VcsPerVnet; k++) begin
      if (!vc_open(k) && model_credit[k] == VcDepth) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || !HubMode) begin
      reset_hub_model();
      model_cycle = 0;
    end else begin
      longint unsigned grant_cycle;
      grant_cycle = model_cycle - 1;

      // Grant of the cycle before
      if (link_la_out.valid && link_la_out.vnet == VNET_CTRL) begin
        if (scan_could_go(grant_cycle)) fail("CTRL flit granted while a SCAN flit could go");
        if (model_open_vc.size() != 0) ctrl_in_gaps++;
      end
      if (link_la_out.valid && link_la_out.vnet == VNET_SCAN) begin
        int unsigned vc;
        int          position;
        vc = link_la_out.vc;
        position = -1;
        foreach (model_open_vc[i]) if (model_open_vc[i] == vc) position = i;
        if (link_la_out.ftype[0]) begin
          if (position >= 0) fail($sformatf("SCAN head on VC %0d of an open packet", vc));
          if (model_open_vc.size() >= 2) fail("third SCAN packet opened");
          if (model_tail_at.size() == 0 || model_tail_at[0] + 1 > grant_cycle) begin
            fail("SCAN head granted before its tail was in its buffer");
          end
          if (vc == 1 && model_credit[0] == VcDepth && !vc_open(0)) begin
            fail("SCAN packet opened on VC 1 while VC 0 was free");
          end
          position = model_open_vc.size();
          model_open_vc.push_back(vc);
          model_open_buf.push_back(model_open_turn);
          model_open_turn = 1 - model_open_turn;
          if (model_tail_at.size() != 0) void'(model_tail_at.pop_front());
        end else if (position < 0) begin
          fail($sformatf("SCAN flit on VC %0d outside an open packet", vc));
          position = 0;
        end
        // The older open packet has the first claim on the link
        for (int i = 0; i < position; i++) begin
          if (model_credit[model_open_vc[i]] > 0) begin
            fail("younger SCAN packet granted while the older one had a credit");
          end
        end
        if (position > 0) younger_grants++;
        if (model_credit[vc] <= 0) fail($sformatf("SCAN grant on VC %0d without a credit", vc));
        model_credit[vc]--;
        if (link_la_out.ftype[1] && position < model_open_vc.size()) begin
          model_busy[model_open_buf[position]] = 1'b0;
          model_open_vc.delete(position);
          model_open_buf.delete(position);
        end
      end
      if (model_open_vc.size() == 2) two_open_cycles++;

      // Credit given in this cycle
      if (link_credit_in.valid && link_credit_in.vc / VcsPerVnet == VNET_SCAN) begin
        model_credit[link_credit_in.vc%VcsPerVnet]++;
      end

      // Ready of this cycle: high inside a packet, else the buffer in turn empty
      if (model_in_packet && !tx_ready[VNET_SCAN]) fail("tx_ready_o[SCAN] low inside a packet");
      // The NI takes nothing in the first cycle after reset
      if (!model_in_packet && model_cycle != 0 &&
          tx_ready[VNET_SCAN] == model_busy[model_write_turn]) begin
        fail($sformatf(
             "tx_ready_o[SCAN] %0d with the buffer in turn %s",
             tx_ready[VNET_SCAN],
             model_busy[model_write_turn] ? "holding a packet" : "empty"
             ));
      end
      if (tx_valid[VNET_SCAN] && tx_ready[VNET_SCAN]) begin
        if (tx_flit[VNET_SCAN].head) model_busy[model_write_turn] = 1'b1;
        model_in_packet = !tx_flit[VNET_SCAN].tail;
        if (tx_flit[VNET_SCAN].tail) begin
          model_tail_at.push_back(model_cycle);
          model_write_turn = 1 - model_write_turn;
        end
      end
      model_cycle++;
    end
  end

  // ==========================================================================
  // Client streams
  // ==========================================================================

  int unsigned rx_ready_percent = 100;
  ni_packet    rx_assembly            [NumVnets];
  int unsigned rx_packets             [NumVnets];
  int          release_delay          [       $];
  ni_packet    tx_queue               [NumVnets] [$];
  ni_packet    tx_current             [NumVnets];
  int unsigned tx_index               [NumVnets];
  ni_packet    expect_link            [NumVnets] [$];
  int unsigned tx_valid_percent = 100;
  bit          tx_in_packet           [NumVnets];

  task automatic reset_streams();
    foreach (rx_assembly[v]) rx_assembly[v] = null;
    foreach (tx_queue[v]) tx_queue[v].delete();
    foreach (tx_current[v]) tx_current[v] = null;
    foreach (expect_link[v]) expect_link[v].delete();
    release_delay.delete();
  endtask

  // Inbound streams, and the scan host's release some cycles after each tail
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (rx_ready[v]) rx_ready[v] <= 1'b0;
      foreach (rx_valid[v]) if (rx_valid[v]) fail($sformatf("rx_valid_o[%0d] in reset", v));
      scan_release <= 1'b0;
    end else begin
      // The first edge that sees the fence: a SCAN packet whose head is not yet
      // offered will be sunk, and the one offered or in delivery stays whole
      if (scan_snapshot && (fence || !pwr_ok)) begin
        int unsigned keep;
        keep = (rx_assembly[VNET_SCAN] != null ||
                (rx_valid[VNET_SCAN] && rx_flit[VNET_SCAN].head)) ? 1 : 0;
        while (expect_rx[VNET_SCAN].size() > keep) begin
          void'(expect_rx[VNET_SCAN].pop_back());
          sunk_expected++;
        end
        scan_snapshot = 1'b0;
      end
      for (int v = 0; v < NumVnets; v++) begin
        if (rx_valid[v] && rx_ready[v]) begin
          if (rx_flit[v].head) begin
            if (rx_assembly[v] != null) fail($sformatf("rx[%0d] head inside a packet", v));
            rx_assembly[v]      = new();
            rx_assembly[v].vnet = vnet_e'(v);
          end else if (rx_assembly[v] == null) begin
            fail($sformatf("rx[%0d] flit outside a packet", v));
            rx_assembly[v] = new();
          end
          rx_assembly[v].flits.push_back(rx_flit[v].payload);
          if (rx_flit[v].tail) begin
            inbound_packet(rx_assembly[v]);
            rx_assembly[v] = null;
          end
        end
        rx_ready[v] <= ($urandom_range(99) < rx_ready_percent);
      end

      scan_release <= 1'b0;
      foreach (release_delay[i]) release_delay[i]--;
      if (release_delay.size() != 0 && release_delay[0] <= 0) begin
        void'(release_delay.pop_front());
        scan_release <= 1'b1;
        scan_due.push_back($time + 10);
      end
    end
  end

  // Outbound streams from the clients
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (tx_valid[v]) tx_valid[v] <= 1'b0;
      foreach (tx_current[v]) tx_current[v] = null;
      foreach (tx_ready[v]) if (tx_ready[v]) fail($sformatf("tx_ready_o[%0d] in reset", v));
    end else begin
      for (int v = 0; v < NumVnets; v++) begin
        if (!HubMode && v != VNET_REQ && tx_ready[v]) fail($sformatf("tx_ready_o[%0d] raised", v));
      end
      if (!HubMode && msg_ready[UNIT_REGS]) fail("msg_ready_o[UNIT_REGS] raised");
      for (int v = 0; v < NumVnets; v++) begin
        if (tx_valid[v] && tx_ready[v]) begin
          tx_index[v]++;
          if (tx_index[v] == tx_current[v].flits.size()) tx_current[v] = null;
        end
        if (tx_current[v] == null && tx_queue[v].size() != 0) begin
          tx_current[v] = tx_queue[v].pop_front();
          tx_index[v]   = 0;
          expect_link[v].push_back(tx_current[v]);
        end
        if (tx_current[v] != null && ((tx_valid[v] && !tx_ready[v]) || $urandom_range(
                99
            ) < tx_valid_percent)) begin
          tx_valid[v]        <= 1'b1;
          tx_flit[v].head    <= (tx_index[v] == 0);
          tx_flit[v].tail    <= (tx_index[v] == tx_current[v].flits.size() - 1);
          tx_flit[v].payload <= tx_current[v].flits[tx_index[v]];
        end else begin
          tx_valid[v] <= 1'b0;
          tx_flit[v]  <= pkt_flit_t'({$urandom, $urandom, $urandom});
        end
      end
    end
  end

  function automatic ni_packet next_scan_expected(flit_t flit);
    if (expect_link[VNET_SCAN].size() == 0) begin
      fail($sformatf("unexpected SCAN head %016h", flit.payload));
      return null;
    end
    return expect_link[VNET_SCAN].pop_front();
  endfunction

  function automatic void inbound_packet(ni_packet packet);
    vnet_e v;
    v = packet.vnet;
    rx_packets[v]++;
    if (expect_rx[v].size() == 0) begin
      fail($sformatf("unexpected packet on rx[%0d], head %016h", v, packet.flits[0]));
      return;
    end
    if (!same_packet(packet, expect_rx[v][0])) begin
      fail($sformatf(
           "rx[%0d] packet head %016h, %0d flits, want head %016h, %0d flits",
           v,
           packet.flits[0],
           packet.flits.size(),
           expect_rx[v][0].flits[0],
           expect_rx[v][0].flits.size()
           ));
    end
    void'(expect_rx[v].pop_front());
    if (!HubMode && v == VNET_SCAN) release_delay.push_back($urandom_range(12));
  endfunction

  // ==========================================================================
  // Units: command buffers, messages and register responders
  // ==========================================================================

  int unsigned cmd_ready_percent       [NumUnits];
  cmd_t        expect_cmd              [NumUnits] [$];
  msg_t        unit_queue              [NumUnits] [$];
  msg_t        unit_current            [NumUnits];
  bit          unit_busy               [NumUnits];
  int unsigned msg_valid_percent = 100;


  task automatic reset_units();
    foreach (expect_cmd[u]) expect_cmd[u].delete();
    foreach (unit_queue[u]) unit_queue[u].delete();
    foreach (unit_busy[u]) unit_busy[u] = 1'b0;
    foreach (handed[u]) handed[u].delete();
    unreceived_cycles.delete();
    scan_due.delete();
    ctrl_due.delete();
  endtask

  // Command buffers of the units
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (cmd_ready[u]) cmd_ready[u] <= 1'b0;
      foreach (cmd_valid[u]) if (cmd_valid[u]) fail($sformatf("cmd_valid_o[%0d] in reset", u));
    end else begin
      int active;
      active = 0;
      for (int u = 0; u < NumUnits; u++) begin
        if (cmd_valid[u]) active++;
        if (cmd_valid[u] && (HubMode || u == UNIT_REGS || u == UNIT_SCAN)) begin
          fail($sformatf("cmd_valid_o[%0d] raised", u));
        end
        if (cmd_valid[u] && cmd_ready[u]) begin
          if (take_either(cmd, unit_e'(u))) begin
            // A command queued when the fence started, handed on after all
          end else if (expect_cmd[u].size() == 0) begin
            fail($sformatf("unexpected command %p for unit %0d", cmd, u));
          end else begin
            if (cmd != expect_cmd[u][0]) begin
              fail($sformatf("unit %0d command %p, want %p", u, cmd, expect_cmd[u][0]));
            end
            void'(expect_cmd[u].pop_front());
          end
          ctrl_due.push_back($time);
        end
        cmd_ready[u] <= ($urandom_range(99) < cmd_ready_percent[u]);
      end
      if (active > 1) fail("cmd_valid_o not one-hot");
    end
  end

  // Command handshake rule
  cmd_t cmd_held;
  logic [NumUnits-1:0] cmd_waiting = '0;

  always @(posedge clk_i) begin
    for (int u = 0; u < NumUnits; u++) begin
      if (rst_ni && cmd_waiting[u] && (!cmd_valid[u] || cmd != cmd_held)) begin
        fail($sformatf("command to unit %0d withdrawn or changed before ready", u));
      end
      cmd_waiting[u] <= rst_ni && cmd_valid[u] && !cmd_ready[u];
    end
    cmd_held <= cmd;
  end

  // Unit messages
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (msg_valid[u]) msg_valid[u] <= 1'b0;
      foreach (unit_busy[u]) unit_busy[u] = 1'b0;
      foreach (msg_ready[u]) if (msg_ready[u]) fail($sformatf("msg_ready_o[%0d] in reset", u));
    end else begin
      for (int u = 1; u < NumUnits; u++) begin
        if (msg_valid[u] && msg_ready[u]) begin
          handed_t entry;
          entry.message = unit_current[u];
          entry.cycle   = $time;
          handed[u].push_back(entry);
          unreceived_cycles.push_back($time);
          unit_busy[u] = 1'b0;
        end
        if (!unit_busy[u] && unit_queue[u].size() != 0) begin
          unit_current[u] = unit_queue[u].pop_front();
          unit_busy[u]    = 1'b1;
        end
        if (unit_busy[u] && ((msg_valid[u] && !msg_ready[u]) || $urandom_range(
                99
            ) < msg_valid_percent)) begin
          msg_valid[u] <= 1'b1;
          msg[u]       <= unit_current[u];
        end else begin
          msg_valid[u] <= 1'b0;
          msg[u]       <= msg_t'({$urandom, $urandom, $urandom, $urandom});
        end
      end
      msg_valid[UNIT_REGS] <= 1'b0;
      msg[UNIT_REGS]       <= msg_t'({$urandom, $urandom, $urandom, $urandom});
    end
  end

  // Register responders of units 1 to 3; the NI must pick the addressed unit
  logic [31:0] unit_regs[NumUnits][64];
  typedef struct {
    logic                    write;
    logic [RegAddrWidth-1:0] addr;
    logic [31:0]             wdata;
  } access_t;
  access_t expect_access[$];

  function automatic bit responder_refuses(logic [RegAddrWidth-1:0] address, logic write);
    return address[7:0] >= 8'hC0 || (write && address[7:0] >= 8'h80) || address[1:0] != 2'b0;
  endfunction

  always @(posedge clk_i) begin
    for (int u = 0; u < NumUnits; u++) reg_rsp[u] <= reg_rsp_t'({$urandom, $urandom});
    if (!rst_ni) begin
      if (reg_req.valid) fail("reg_req_o valid in reset");
    end else if (reg_req.valid) begin
      int unsigned unit;
      unit = reg_req.addr[11:8];
      if (HubMode) fail("register access in hub mode");
      if (reg_req.host != HOST_NONE) fail("reg_req_o host is not HOST_NONE");
      if (unit >= NumUnits) begin
        // The NI answers these with ERROR; an access on the bus is not checked
      end else if (expect_access.size() == 0) begin
        fail($sformatf("unexpected register access %p", reg_req));
      end else begin
        if (reg_req.write != expect_access[0].write || reg_req.addr != expect_access[0].addr ||
            (reg_req.write && reg_req.wdata != expect_access[0].wdata)) begin
          fail($sformatf("register access %p, want %p", reg_req, expect_access[0]));
        end
        void'(expect_access.pop_front());
      end
      if (unit >= 1 && unit < NumUnits) begin
        reg_rsp[unit].error <= responder_refuses(reg_req.addr, reg_req.write);
        reg_rsp[unit].rdata <= unit_regs[unit][reg_req.addr[7:2]];
        if (reg_req.write && !responder_refuses(reg_req.addr, 1'b1)) begin
          unit_regs[unit][reg_req.addr[7:2]] <= reg_req.wdata;
        end
      end
    end
  end

  // ==========================================================================
  // Controller: commands, expected answers and end-to-end credits
  // ==========================================================================


  task automatic reset_controller();
    ctrl_credits = CtrlQueuePackets;
    scan_credits = ScanQueuePackets;
    expect_answer.delete();
    expect_access.delete();
    model_scratch = '0;
    model_unknown = 0;
    foreach (model_regs[u, r]) model_regs[u][r] = unit_regs[u][r];
  endtask

  function automatic msg_t compl_msg(logic [TagWidth-1:0] tag, unit_e unit, status_e status);
    msg_t          m;
    compl_fields_t fields;
    fields        = '0;
    fields.unit   = unit;
    fields.status = status;
    m             = '0;
    m.mtype       = MSG_COMPL;
    m.tag         = tag;
    m.fields      = fields;
    return m;
  endfunction

  // Expected handling of one CTRL packet, in the order its head left the router
  function automatic void ctrl_command(ni_packet packet);
    head_t           head;
    reg_cmd_fields_t fields;
    int unsigned     unit;
    unit_e           target;
    bit              wellformed;
    msg_t            answer;

    head   = packet.flits[0];
    fields = head.fields;
    unit   = fields.addr[11:8];
    ctrl_sent++;

    case (head.mtype)
      MSG_REG_WR:    wellformed = (packet.flits.size() == 2);
      MSG_REG_RD:    wellformed = (packet.flits.size() == 1);
      MSG_MBIST_RUN: wellformed = (packet.flits.size() == 1);
      MSG_LRC_CMD:   wellformed = (packet.flits.size() == 1);
      default:       wellformed = 1'b0;
    endcase
    target = !wellformed ? UNIT_REGS : (head.mtype == MSG_MBIST_RUN) ? UNIT_MBIST :
             (head.mtype == MSG_LRC_CMD) ? UNIT_LRC : UNIT_REGS;

    // A malformed packet is counted as received, also under the fence
    if ((packet.sink || fenced_expect) && !wellformed) model_unknown++;
    if (packet.sink) begin
      expect_answer.push_back(compl_msg(head.tag, target, packet.sink_status));
      return;
    end
    if (fenced_expect) begin
      expect_answer.push_back(compl_msg(
                              head.tag, target, power_only ? STATUS_ABORTED : STATUS_FENCED));
      return;
    end

    if (!wellformed) begin
      model_unknown++;
      expect_answer.push_back(compl_msg(head.tag, UNIT_REGS, STATUS_ERROR));
      return;
    end

    if (target != UNIT_REGS) begin
      cmd_t command;
      command.mtype  = head.mtype;
      command.tag    = head.tag;
      command.fields = head.fields;
      expect_cmd[target].push_back(command);
      return;
    end

    answer = compl_msg(head.tag, UNIT_REGS, STATUS_OK);
    if (unit < NumUnits) begin
      access_t access;
      access.write = (head.mtype == MSG_REG_WR);
      access.addr  = fields.addr;
      access.wdata = access.write ? packet.flits[1][31:0] : '0;
      expect_access.push_back(access);
    end
    if (unit == 0) begin
      logic [7:0] offset;
      offset = fields.addr[7:0];
      if (head.mtype == MSG_REG_RD) begin
        answer.mtype = MSG_RD_DATA;
        case (offset)
          CREG_NI_ID:      answer.fields = {20'b0, 2'b0, TileY, 2'b0, TileX, TileCluster};
          CREG_NI_STATUS:  answer.fields = 32'h1;
          CREG_NI_UNKNOWN: answer.fields = model_unknown;
          CREG_NI_SCRATCH: answer.fields = model_scratch;
          default:         answer = compl_msg(head.tag, UNIT_REGS, STATUS_ERROR);
        endcase
      end else begin
        if (offset == CREG_NI_SCRATCH) model_scratch = packet.flits[1][31:0];
        else answer = compl_msg(head.tag, UNIT_REGS, STATUS_ERROR);
      end
    end else if (unit >= NumUnits) begin
      answer = compl_msg(head.tag, UNIT_REGS, STATUS_ERROR);
    end else begin
      if (responder_refuses(fields.addr, head.mtype == MSG_REG_WR)) begin
        answer = compl_msg(head.tag, UNIT_REGS, STATUS_ERROR);
      end else if (head.mtype == MSG_REG_WR) begin
        model_regs[unit][fields.addr[7:2]] = packet.flits[1][31:0];
      end else begin
        answer.mtype  = MSG_RD_DATA;
        answer.fields = model_regs[unit][fields.addr[7:2]];
      end
    end
    expect_answer.push_back(answer);
  endfunction

  // Send a CTRL or SCAN packet under the end-to-end credits
  task automatic controller_send(ni_packet packet);
    int waited;
    waited = 0;
    if (!HubMode && packet.vnet == VNET_CTRL) begin
      while (ctrl_credits == 0 && waited < 20000) begin
        @(posedge clk_i);
        waited++;
      end
      ctrl_credits--;
    end else if (!HubMode && packet.vnet == VNET_SCAN) begin
      while (scan_credits == 0 && waited < 20000) begin
        @(posedge clk_i);
        waited++;
      end
      scan_credits--;
      scan_sent++;
    end
    if (waited >= 20000) fail("no end-to-end credit returned");
    vc_queue[pick_vc(packet.vnet)].push_back(packet);
  endtask

  // XY route at the NI's own router, which the NI writes into each head
  function automatic port_e first_hop(endpoint_t dst);
    if (dst.x > TileX) return PORT_EAST;
    if (dst.x < TileX) return PORT_WEST;
    if (dst.y > TileY) return PORT_NORTH;
    if (dst.y < TileY) return PORT_SOUTH;
    if (dst.port == EP_CTRL) return PORT_WEST;
    if (dst.port == EP_ALLOC) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  // SCAN packet of the hub-mode NI, matched when its head left
  function automatic void hub_scan_packet(ni_packet packet, ni_packet want);
    head_t head;
    head_t want_head;
    if (want == null) return;
    head = packet.flits[0];
    want_head = want.flits[0];
    if (head.la_port != first_hop(head.dst)) fail("SCAN head with a wrong lookahead port");
    head.la_port = want_head.la_port;
    packet.flits[0] = head;
    if (!same_packet(packet, want)) begin
      fail($sformatf("SCAN packet head %016h, want %016h", packet.flits[0], want.flits[0]));
    end
  endfunction

  // Outbound packets seen on the link
  function automatic void outbound_packet(ni_packet packet);
    head_t head;
    head_t want;
    msg_t  m;
    vnet_e v;

    v    = packet.vnet;
    head = packet.flits[0];
    if (head.la_port != first_hop(head.dst)) begin
      fail($sformatf(
           "head %016h with lookahead port %0d, want %0d",
           packet.flits[0],
           head.la_port,
           first_hop(
               head.dst
           )
           ));
    end
    if (HubMode || v != VNET_CTRL) begin
      // The client's own lookahead field is replaced by the NI
      if (expect_link[v].size() != 0) begin
        want = expect_link[v][0].flits[0];
        head.la_port = want.la_port;
        packet.flits[0] = head;
      end
      if (!HubMode && v != VNET_REQ) fail($sformatf("cluster sent a packet on VNET %0d", v));
      if (expect_link[v].size() == 0) begin
        fail($sformatf("unexpected packet on VNET %0d, head %016h", v, packet.flits[0]));
      end else begin
        if (!same_packet(packet, expect_link[v][0])) begin
          fail($sformatf(
               "VNET %0d packet head %016h, want %016h",
               v,
               packet.flits[0],
               expect_link[v][0].flits[0]
               ));
        end
        void'(expect_link[v].pop_front());
      end
      return;
    end

    if (head.dst != CtrlEp || head.src != TileEp ||
        head.len != LengthWidth'(packet.flits.size()) || packet.flits.size() > 2) begin
      fail($sformatf(
           "malformed CTRL packet from the NI, head %016h, %0d flits",
           packet.flits[0],
           packet.flits.size()
           ));
    end
    m          = '0;
    m.mtype    = head.mtype;
    m.tag      = head.tag;
    m.fields   = head.fields;
    m.has_data = (packet.flits.size() == 2);
    m.data     = m.has_data ? packet.flits[1] : '0;

    if (m.mtype == MSG_CREDIT) begin
      credit_fields_t credit;
      credit = m.fields;
      if (m.tag != '0 || m.has_data || credit.zero != '0) fail("malformed CREDIT");
      if (credit.ctrl == 0 && credit.scan == 0) fail("CREDIT carrying no credit");
      credit_arrived(credit.ctrl, credit.scan);
      return;
    end

    for (int u = 1; u < NumUnits; u++) begin
      if (handed[u].size() != 0 && handed[u][0].message == m) begin
        foreach (unreceived_cycles[i]) begin
          if (unreceived_cycles[i] == handed[u][0].cycle) begin
            unreceived_cycles.delete(i);
            break;
          end
        end
        void'(handed[u].pop_front());
        return;
      end
    end
    if (expect_answer.size() != 0 && expect_answer[0] == m) begin
      void'(expect_answer.pop_front());
      return;
    end
    if (m.mtype == MSG_COMPL && !m.has_data) begin
      compl_fields_t fields;
      fields = m.fields;
      if (fields.info == '0 && fields.zero == '0) begin
        foreach (either_cmds[i]) begin
          if (either_cmds[i].command.tag == m.tag && either_cmds[i].unit == fields.unit &&
              either_cmds[i].status == fields.status) begin
            either_cmds.delete(i);
            either_answered++;
            return;
          end
        end
      end
    end
    fail($sformatf(
         "unexpected CTRL message %p; next answer %p",
         m,
         (expect_answer.size() != 0) ? expect_answer[0] : msg_t'('0)
         ));
  endfunction

  // A CREDIT must follow every unit message handed over before its credits became due
  function automatic void credit_arrived(int unsigned ctrl, int unsigned scan);
    longint unsigned due;
    longint unsigned oldest;
    bit              check;
    ctrl_credits += ctrl;
    scan_credits += scan;
    credits_seen_ctrl += ctrl;
    credits_seen_scan += scan;
    if (ctrl_credits > CtrlQueuePackets || scan_credits > ScanQueuePackets) begin
      fail($sformatf(
           "end-to-end credits above the queue size: CTRL %0d SCAN %0d", ctrl_credits, scan_credits
           ));
    end
    due   = 0;
    check = 1'b0;
    if (scan_order_check) begin
      for (int i = 0; i < scan; i++) begin
        if (scan_due.size() == 0) begin
          fail("SCAN credit without a release");
          break;
        end
        due   = (scan_due[0] > due) ? scan_due[0] : due;
        check = 1'b1;
        void'(scan_due.pop_front());
      end
    end
    if (ctrl_order_check) begin
      for (int i = 0; i < ctrl; i++) begin
        if (ctrl_due.size() == 0) begin
          fail("CTRL credit before the command was taken");
          break;
        end
        due   = (ctrl_due[0] > due) ? ctrl_due[0] : due;
        check = 1'b1;
        void'(ctrl_due.pop_front());
      end
    end
    if (!check || unreceived_cycles.size() == 0) return;
    oldest = unreceived_cycles[0];
    foreach (unreceived_cycles[i]) if (unreceived_cycles[i] < oldest) oldest = unreceived_cycles[i];
    if (oldest < due) begin
      fail($sformatf(
           "CREDIT due at cycle %0d overtook a message handed over at cycle %0d", due, oldest));
    end
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================

  logic [TagWidth-1:0] next_tag = 8'h01;

  function automatic logic [TagWidth-1:0] new_tag();
    next_tag = (next_tag == 8'hFF) ? 8'h01 : next_tag + 1'b1;
    return next_tag;
  endfunction

  task automatic send_reg(bit write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata = '0);
    ni_packet        packet;
    reg_cmd_fields_t fields;
    fields = '0;
    fields.addr = address;
    packet =
        make_packet(VNET_CTRL, write ? MSG_REG_WR : MSG_REG_RD, write ? 2 : 1, new_tag(), fields);
    if (write) packet.flits[1] = {32'b0, wdata};
    controller_send(packet);
  endtask

  task automatic send_unit_cmd(unit_e unit);
    ni_packet packet;
    packet = make_packet(VNET_CTRL, (unit == UNIT_MBIST) ? MSG_MBIST_RUN : MSG_LRC_CMD, 1,
                         new_tag(), $urandom);
    controller_send(packet);
  endtask

  task automatic send_scan(int unsigned length);
    ni_packet packet;
    packet = make_packet(VNET_SCAN, (length == 1) ? MSG_SCAN_SETUP : MSG_SCAN_DATA, length,
                         new_tag(), $urandom);
    controller_send(packet);
  endtask

  function automatic msg_t random_unit_msg(unit_e unit);
    msg_t m;
    m = '0;
    m.mtype = (unit == UNIT_SCAN) ?
        MSG_SCAN_RESULT : ($urandom_range(1) ? MSG_COMPL : MSG_MBIST_FAIL);
    m.tag = new_tag();
    m.fields = $urandom;
    m.has_data = (m.mtype == MSG_MBIST_FAIL);
    m.data = m.has_data ? {$urandom, $urandom} : '0;
    return m;
  endfunction

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited;
    bit          busy;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      busy = 1'b0;
      foreach (vc_queue[v]) if (vc_queue[v].size() != 0 || vc_current[v] != null) busy = 1'b1;
      foreach (expect_rx[v]) if (expect_rx[v].size() != 0) busy = 1'b1;
      foreach (expect_link[v]) if (expect_link[v].size() != 0) busy = 1'b1;
      foreach (tx_queue[v]) if (tx_queue[v].size() != 0) busy = 1'b1;
      foreach (unit_queue[u]) if (unit_queue[u].size() != 0 || unit_busy[u]) busy = 1'b1;
      foreach (handed[u]) if (handed[u].size() != 0) busy = 1'b1;
      foreach (expect_cmd[u]) if (expect_cmd[u].size() != 0) busy = 1'b1;
      if (expect_answer.size() != 0 || release_delay.size() != 0) busy = 1'b1;
      if (either_cmds.size() != 0) busy = 1'b1;
      if (!HubMode && (ctrl_credits != CtrlQueuePackets || scan_credits != ScanQueuePackets))
        busy = 1'b1;
    end while (busy && waited < limit);
    if (busy) begin
      fail($sformatf(
           "not quiet after %0d cycles: %0d answers, %0d rx, credits CTRL %0d SCAN %0d",
           limit,
           expect_answer.size(),
           expect_rx[VNET_SCAN].size(),
           ctrl_credits,
           scan_credits
           ));
    end
    repeat (10) @(posedge clk_i);
  endtask

  // Release reset with a one-flit packet already on link_in_i, so it is taken
  // in the first cycle after reset
  task automatic first_cycle_flit(ni_packet packet);
    flit_t flit;
    flit            = '0;
    flit.payload    = packet.flits[0];
    flit.ctrl.vnet  = packet.vnet;
    flit.ctrl.ftype = FLIT_HEADTAIL;
    @(negedge clk_i);
    if (!HubMode && packet.vnet == VNET_CTRL) ctrl_credits--;
    in_credits[packet.vnet*VcsPerVnet]--;
    head_sent(packet);
    link_in.valid = 1'b1;
    link_in.flit  = flit;
    rst_ni        = 1'b1;
  endtask

  task automatic set_backpressure(int unsigned percent);
    link_valid_percent    = percent;
    credit_return_percent = percent;
    rx_ready_percent      = percent;
    tx_valid_percent      = percent;
    msg_valid_percent     = percent;
    foreach (cmd_ready_percent[u]) cmd_ready_percent[u] = percent;
  endtask

  task automatic do_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    reset_inbound();
    reset_outbound();
    reset_streams();
    reset_units();
    reset_controller();
  endtask

  // ==========================================================================
  // Cluster-mode tests
  // ==========================================================================

  task automatic cluster_tests();
    // Register round trips through the responder
    phase = "registers";
    send_reg(1'b0, 12'h000);
    send_reg(1'b0, 12'h004);
    send_reg(1'b1, 12'h00C, 32'hCAFE_F00D);
    send_reg(1'b0, 12'h00C);
    send_reg(1'b1, 12'h000, 32'h1);
    send_reg(1'b0, 12'h010);
    for (int i = 0; i < 40; i++) begin
      logic [RegAddrWidth-1:0] address;
      address = {4'($urandom_range(1, 4)), 8'($urandom_range(255) & 8'hFC)};
      if (i % 7 == 0) address[1:0] = 2'b01;
      send_reg(1'($urandom_range(1)), address, $urandom);
    end
    wait_quiet(20000);

    // Unit commands, SCAN and RSP packets, unit messages, all together
    phase = "mixed traffic";
    for (int i = 0; i < 30; i++) begin
      unit_queue[UNIT_SCAN].push_back(random_unit_msg(UNIT_SCAN));
      unit_queue[UNIT_MBIST].push_back(random_unit_msg(UNIT_MBIST));
      unit_queue[UNIT_LRC].push_back(random_unit_msg(UNIT_LRC));
    end
    for (int i = 0; i < 60; i++) begin
      case ($urandom_range(
          5
      ))
        0: send_unit_cmd(UNIT_MBIST);
        1: send_unit_cmd(UNIT_LRC);
        2: send_scan($urandom_range(9, 1));
        3: begin
          ni_packet packet;
          packet =
              make_packet(VNET_RSP, MSG_SPARE_GRANT, $urandom_range(2, 1), new_tag(), $urandom);
          controller_send(packet);
        end
        4: begin
          ni_packet packet;
          packet = make_packet(VNET_REQ, MSG_SPARE_REQ, 1, new_tag(), $urandom);
          packet.flits[0] = make_head(
              MSG_SPARE_REQ,
              1,
              packet.flits[0][42:35],
              $urandom,
              '{x: 2'd0, y: 2'd0, port: EP_ALLOC},
              TileEp
          );
          tx_queue[VNET_REQ].push_back(packet);
        end
        default: send_reg(1'($urandom_range(1)), {4'd2, 8'($urandom_range(63) * 4)}, $urandom);
      endcase
    end
    wait_quiet(40000);

    // Backpressure on every stream
    phase = "backpressure";
    set_backpressure(45);
    for (int i = 0; i < 20; i++) begin
      unit_queue[UNIT_SCAN].push_back(random_unit_msg(UNIT_SCAN));
      unit_queue[UNIT_MBIST].push_back(random_unit_msg(UNIT_MBIST));
      unit_queue[UNIT_LRC].push_back(random_unit_msg(UNIT_LRC));
    end
    for (int i = 0; i < 80; i++) begin
      case ($urandom_range(
          4
      ))
        0: send_unit_cmd(unit_e'($urandom_range(1) ? UNIT_MBIST : UNIT_LRC));
        1: send_scan($urandom_range(9, 1));
        2: begin
          ni_packet packet;
          packet =
              make_packet(VNET_RSP, MSG_BOOT_RECORD, $urandom_range(2, 1), new_tag(), $urandom);
          controller_send(packet);
        end
        3:
        send_reg(1'($urandom_range(1)), {4'($urandom_range(3)), 8'($urandom_range(63) * 4)},
                 $urandom);
        default: begin
          ni_packet packet;
          packet = make_packet(VNET_REQ, MSG_SPARE_REQ, 1, new_tag(), $urandom);
          tx_queue[VNET_REQ].push_back(packet);
        end
      endcase
    end
    wait_quiet(80000);
    set_backpressure(100);

    // Malformed and unknown packets
    phase = "unknown types";
    begin
      ni_packet packet;
      packet = make_packet(VNET_CTRL, msg_type_e'(5'h05), 1, new_tag(), $urandom);
      controller_send(packet);
      packet = make_packet(VNET_CTRL, MSG_SCAN_SETUP, 1, new_tag(), $urandom);
      controller_send(packet);
      packet = make_packet(VNET_CTRL, MSG_REG_WR, 1, new_tag(), 32'h00C);
      controller_send(packet);
      packet = make_packet(VNET_CTRL, MSG_REG_RD, 2, new_tag(), 32'h00C);
      controller_send(packet);
      packet = make_packet(VNET_CTRL, MSG_MBIST_RUN, 3, new_tag(), 32'h0);
      controller_send(packet);
      send_reg(1'b0, 12'h008);
      send_reg(1'b1, 12'h008, 32'h0);
      send_reg(1'b0, 12'h008);
    end
    wait_quiet(20000);

    // A CTRL credit waits for the unit to take its command
    phase = "credit on command taken";
    ctrl_due.delete();
    scan_due.delete();
    ctrl_order_check = 1'b1;
    cmd_ready_percent[UNIT_MBIST] = 0;
    credits_seen_ctrl = 0;
    send_unit_cmd(UNIT_MBIST);
    repeat (200) @(posedge clk_i);
    if (credits_seen_ctrl != 0) fail("CTRL credit returned before the unit took the command");
    cmd_ready_percent[UNIT_MBIST] = 100;
    wait_quiet(2000);
    if (credits_seen_ctrl != 1) fail($sformatf("%0d CTRL credits, want 1", credits_seen_ctrl));

    // Credits never overtake unit messages handed over before them
    phase = "credit order";
    credit_return_percent = 30;
    for (int i = 0; i < 40; i++) begin
      unit_queue[UNIT_MBIST].push_back(random_unit_msg(UNIT_MBIST));
      unit_queue[UNIT_SCAN].push_back(random_unit_msg(UNIT_SCAN));
      if (i % 2 == 0) send_unit_cmd(UNIT_MBIST);
      if (i % 3 == 0) send_scan($urandom_range(9, 2));
      repeat ($urandom_range(6)) @(posedge clk_i);
    end
    wait_quiet(40000);
    ctrl_order_check = 1'b0;
    credit_return_percent = 100;

    // One VNET on two VCs, flits interleaved, delivered in head order
    phase = "interleaved VCs";
    for (int round = 0; round < 6; round++) begin
      ni_packet first;
      ni_packet second;
      vnet_e    v;
      v = (round % 2) ? VNET_RSP : VNET_SCAN;
      first = make_packet(
          v,
          (v == VNET_SCAN) ? MSG_SCAN_DATA : MSG_BOOT_RECORD,
          (v == VNET_SCAN) ? 9 : 2,
          new_tag(),
          $urandom
      );
      second = make_packet(
          v,
          (v == VNET_SCAN) ? MSG_SCAN_DATA : MSG_BOOT_RECORD,
          (v == VNET_SCAN) ? 4 : 2,
          new_tag(),
          $urandom
      );
      if (v == VNET_SCAN) begin
        scan_credits -= 2;
        scan_sent += 2;
      end
      rx_ready_percent = 50;
      vc_queue[v*VcsPerVnet+(round/2)%2].push_back(first);
      vc_queue[v*VcsPerVnet+1-(round/2)%2].push_back(second);
      wait_quiet(5000);
    end
    rx_ready_percent = 100;

    // Fence: packets sunk whole, answers FENCED, credits returned, abort raised
    phase = "fence";
    scan_order_check = 1'b0;
    @(posedge clk_i);
    fence <= 1'b1;
    @(posedge clk_i);
    #1;
    if (!abort) fail("abort_o low while fenced");
    fenced_expect = 1'b1;
    power_only    = 1'b0;
    for (int i = 0; i < 12; i++) begin
      case (i % 4)
        0: send_reg(1'b0, 12'h10C);
        1: send_unit_cmd(UNIT_MBIST);
        2: send_unit_cmd(UNIT_LRC);
        default: send_reg(1'b1, 12'h00C, 32'h5555_0000);
      endcase
      begin
        ni_packet packet;
        packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, $urandom_range(9, 2), new_tag(), $urandom);
        controller_send(packet);
        packet = make_packet(VNET_RSP, MSG_SPARE_GRANT, 1, new_tag(), $urandom);
        controller_send(packet);
      end
    end
    wait_quiet(20000);
    if (rx_assembly[VNET_SCAN] != null) fail("partial SCAN packet delivered under the fence");

    // Power low alone answers ABORTED
    phase = "power low";
    fence  <= 1'b0;
    pwr_ok <= 1'b0;
    power_only = 1'b1;
    repeat (3) @(posedge clk_i);
    if (!abort) fail("abort_o low while power is low");
    send_unit_cmd(UNIT_MBIST);
    send_reg(1'b0, 12'h000);
    wait_quiet(5000);
    pwr_ok <= 1'b1;
    fenced_expect = 1'b0;
    power_only    = 1'b0;
    repeat (3) @(posedge clk_i);
    if (abort) fail("abort_o high with fence low and power good");
    scan_order_check = 1'b1;
    scan_due.delete();
    send_reg(1'b0, 12'h00C);
    send_scan(5);
    wait_quiet(5000);

    // A fence that starts while a SCAN packet is offered on rx[SCAN]
    phase = "fence during delivery";
    begin
      ni_packet packet;
      scan_order_check = 1'b0;
      rx_ready_percent = 0;
      packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      controller_send(packet);
      repeat (40) @(posedge clk_i);
      fence <= 1'b1;
      repeat (5) @(posedge clk_i);
      rx_ready_percent = 100;
      wait_quiet(5000);
      fence <= 1'b0;
      repeat (5) @(posedge clk_i);
      scan_order_check = 1'b1;
      scan_due.delete();
    end

    // Reset under traffic, then a command in the first cycle after reset
    phase = "reset under traffic";
    set_backpressure(70);
    for (int i = 0; i < 10; i++) unit_queue[UNIT_MBIST].push_back(random_unit_msg(UNIT_MBIST));
    for (int i = 0; i < 4; i++) begin
      send_scan($urandom_range(9, 1));
      send_reg(1'b0, 12'h000);
    end
    repeat (25) @(posedge clk_i);
    do_reset(3);
    set_backpressure(100);
    first_cycle_flit(make_packet(VNET_CTRL, MSG_REG_RD, 1, new_tag(), 32'h00C));
    #1;
    foreach (tx_ready[v]) if (tx_ready[v]) fail("tx_ready_o high in the first cycle after reset");
    foreach (msg_ready[u]) begin
      if (msg_ready[u]) fail("msg_ready_o high in the first cycle after reset");
    end
    send_reg(1'b0, 12'h00C);
    send_reg(1'b0, 12'h008);
    send_unit_cmd(UNIT_LRC);
    wait_quiet(5000);
  endtask

  // ==========================================================================
  // Fence tests
  // ==========================================================================

  // abort_o is high in every cycle of a fence or power loss that also held in
  // the cycle before, and low when neither held in either cycle
  logic fenced_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && !HubMode) begin
      if ((fence || !pwr_ok) && fenced_q && !abort) fail("abort_o low while fenced");
      if (!(fence || !pwr_ok) && !fenced_q && abort) fail("abort_o high while not fenced");
    end
    if (rst_ni && HubMode && abort) fail("abort_o high in hub mode");
    fenced_q <= rst_ni && (fence || !pwr_ok);
  end

  // Change the fence and power inputs while no packet is on its way in
  task automatic set_fence(bit fence_value, bit power_value);
    @(posedge clk_i);
    fence  <= fence_value;
    pwr_ok <= power_value;
    fenced_expect = fence_value || !power_value;
    power_only    = !fence_value && !power_value;
    if (fenced_expect) scan_snapshot = 1'b1;
    repeat (2) @(posedge clk_i);
  endtask

  // Commands not yet taken by their units may still reach them or be answered
  function automatic void commands_to_either();
    for (int u = 0; u < NumUnits; u++) begin
      while (expect_cmd[u].size() != 0) begin
        either_t entry;
        entry.command = expect_cmd[u].pop_front();
        entry.unit    = unit_e'(u);
        entry.status  = power_only ? STATUS_ABORTED : STATUS_FENCED;
        either_cmds.push_back(entry);
      end
    end
  endfunction

  task automatic send_on_vc(ni_packet packet, int unsigned vc);
    if (packet.vnet == VNET_CTRL) ctrl_credits--;
    if (packet.vnet == VNET_SCAN) begin
      scan_credits--;
      scan_sent++;
    end
    if (ctrl_credits < 0 || scan_credits < 0) fail("test sent past its end-to-end credits");
    vc_queue[vc].push_back(packet);
  endtask

  task automatic wait_head_sent(ni_packet packet, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (waited < limit && !(vc_current[VNET_SCAN * VcsPerVnet] == packet ||
                               vc_current[VNET_SCAN * VcsPerVnet + 1] == packet ||
                               vc_current[VNET_CTRL * VcsPerVnet] == packet ||
                               vc_current[VNET_CTRL * VcsPerVnet + 1] == packet)) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= limit) fail("held packet's head not sent");
  endtask

  // Every kind of inbound packet and outbound stream, in random order
  task automatic fence_traffic(int unsigned count);
    for (int i = 0; i < count; i++) begin
      ni_packet packet;
      case ($urandom_range(
          11
      ))
        0: send_reg(1'b0, 12'h004);
        1: send_reg(1'b1, 12'h00C, $urandom);
        2:
        send_reg(1'($urandom_range(1)), {4'($urandom_range(1, 3)), 8'($urandom_range(63) * 4)},
                 $urandom);
        3: send_unit_cmd(UNIT_MBIST);
        4: send_unit_cmd(UNIT_LRC);
        5: begin
          packet = make_packet(VNET_CTRL, msg_type_e'(5'h05), 1, new_tag(), $urandom);
          controller_send(packet);
        end
        6: begin
          packet = make_packet(VNET_CTRL, MSG_REG_RD, 2, new_tag(), 32'h00C);
          controller_send(packet);
        end
        7: send_scan(1);
        8: send_scan($urandom_range(9, 2));
        9: begin
          packet =
              make_packet(VNET_RSP, MSG_SPARE_GRANT, $urandom_range(2, 1), new_tag(), $urandom);
          controller_send(packet);
        end
        10: begin
          packet = make_packet(VNET_REQ, MSG_SPARE_REQ, 1, new_tag(), $urandom);
          tx_queue[VNET_REQ].push_back(packet);
        end
        default: begin
          unit_queue[UNIT_SCAN].push_back(random_unit_msg(UNIT_SCAN));
          unit_queue[UNIT_MBIST].push_back(random_unit_msg(UNIT_MBIST));
          unit_queue[UNIT_LRC].push_back(random_unit_msg(UNIT_LRC));
        end
      endcase
    end
  endtask

  // Credits and deliveries of one fenced phase
  task automatic fenced_phase(int unsigned count, int unsigned percent);
    int unsigned ctrl_before;
    int unsigned scan_before;
    int unsigned ctrl_credit_before;
    int unsigned scan_credit_before;
    int unsigned delivered_before;
    ctrl_before        = ctrl_sent;
    scan_before        = scan_sent;
    ctrl_credit_before = credits_seen_ctrl;
    scan_credit_before = credits_seen_scan;
    delivered_before   = rx_packets[VNET_SCAN];
    set_backpressure(percent);
    fence_traffic(count);
    wait_quiet(60000);
    set_backpressure(100);
    if (rx_packets[VNET_SCAN] != delivered_before) fail("SCAN packet delivered under the fence");
    if (credits_seen_ctrl - ctrl_credit_before != ctrl_sent - ctrl_before ||
        credits_seen_scan - scan_credit_before != scan_sent - scan_before) begin
      fail($sformatf(
           "credits CTRL %0d SCAN %0d for %0d CTRL and %0d SCAN packets",
           credits_seen_ctrl - ctrl_credit_before,
           credits_seen_scan - scan_credit_before,
           ctrl_sent - ctrl_before,
           scan_sent - scan_before
           ));
    end
    $display("%s: %s: %0d CTRL and %0d SCAN packets sunk and credited", TestName, phase,
             ctrl_sent - ctrl_before, scan_sent - scan_before);
  endtask

  task automatic fence_tests();
    phase = "before the fence";
    send_reg(1'b1, 12'h00C, 32'h1234_5678);
    send_scan(4);
    send_unit_cmd(UNIT_MBIST);
    wait_quiet(5000);

    phase = "fence";
    scan_order_check = 1'b0;
    set_fence(1'b1, 1'b1);
    fenced_phase(80, 60);

    phase = "power low";
    set_fence(1'b0, 1'b0);
    fenced_phase(50, 100);

    phase = "fence and power low";
    set_fence(1'b1, 1'b0);
    fenced_phase(50, 80);

    // Registers unchanged by fenced writes, and traffic as usual
    phase = "fence released";
    set_fence(1'b0, 1'b1);
    scan_order_check = 1'b1;
    scan_due.delete();
    send_reg(1'b0, 12'h00C);
    send_reg(1'b0, 12'h004);
    send_reg(1'b0, 12'h008);
    for (int i = 0; i < 20; i++) begin
      case ($urandom_range(
          3
      ))
        0: send_unit_cmd(UNIT_MBIST);
        1: send_unit_cmd(UNIT_LRC);
        2: send_scan($urandom_range(9, 1));
        default: begin
          send_reg(1'($urandom_range(1)), {4'($urandom_range(3)), 8'($urandom_range(3) * 4)},
                   $urandom);
        end
      endcase
    end
    wait_quiet(20000);

    // Commands and SCAN packets already queued when the fence starts
    for (int round = 0; round < 2; round++) begin
      int unsigned delivered_before;
      int unsigned sunk_before;
      phase                         = round ? "queued at a power loss" : "queued at the fence";
      delivered_before              = rx_packets[VNET_SCAN];
      sunk_before                   = sunk_expected;
      cmd_ready_percent[UNIT_MBIST] = 0;
      cmd_ready_percent[UNIT_LRC]   = 0;
      rx_ready_percent              = 0;
      send_unit_cmd(UNIT_MBIST);
      send_unit_cmd(UNIT_LRC);
      send_unit_cmd(UNIT_MBIST);
      send_scan(9);
      send_scan(5);
      send_scan(3);
      repeat (80) @(posedge clk_i);
      scan_order_check = 1'b0;
      set_fence(round == 0, round != 0 ? 1'b0 : 1'b1);
      commands_to_either();
      repeat (30) @(posedge clk_i);
      cmd_ready_percent[UNIT_MBIST] = 100;
      cmd_ready_percent[UNIT_LRC] = 100;
      rx_ready_percent = 100;
      wait_quiet(20000);
      if (rx_packets[VNET_SCAN] - delivered_before != 1 || sunk_expected - sunk_before != 2) begin
        fail($sformatf(
             "%0d SCAN packets delivered and %0d sunk, want 1 and 2",
             rx_packets[VNET_SCAN] - delivered_before,
             sunk_expected - sunk_before
             ));
      end
      $display("%s: %s: %0d queued commands handed to their units, %0d answered by the NI",
               TestName, phase, either_handed, either_answered);
      either_handed   = 0;
      either_answered = 0;
      set_fence(1'b0, 1'b1);
      scan_order_check = 1'b1;
      scan_due.delete();
      send_scan(6);
      send_unit_cmd(UNIT_MBIST);
      send_reg(1'b0, 12'h00C);
      wait_quiet(5000);
    end
  endtask

  task automatic fence_midpacket_tests();
    localparam int unsigned ScanVc0 = VNET_SCAN * VcsPerVnet;
    localparam int unsigned ScanVc1 = VNET_SCAN * VcsPerVnet + 1;
    localparam int unsigned CtrlVc1 = VNET_CTRL * VcsPerVnet + 1;

    for (int round = 0; round < 2; round++) begin
      ni_packet        first;
      ni_packet        queued;
      ni_packet        held;
      ni_packet        write;
      ni_packet        packet;
      reg_cmd_fields_t fields;
      int unsigned     delivered_before;
      int unsigned     sunk_before;
      bit              power;

      power            = (round == 1);
      phase            = power ? "power off mid-packet" : "fence mid-packet";
      delivered_before = rx_packets[VNET_SCAN];
      sunk_before      = sunk_expected;
      scan_order_check = 1'b0;
      rx_ready_percent = 0;

      // One packet offered and not taken, one whole behind it, one with its body held back
      first            = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      queued           = make_packet(VNET_SCAN, MSG_SCAN_DATA, 4, new_tag(), $urandom);
      held             = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      held.hold_at     = 1;
      hold_release     = 1'b0;
      send_on_vc(first, ScanVc0);
      send_on_vc(queued, ScanVc1);
      send_on_vc(held, ScanVc0);

      // A register write whose tail arrives only under the fence
      fields            = '0;
      fields.addr       = 12'h00C;
      write             = make_packet(VNET_CTRL, MSG_REG_WR, 2, new_tag(), fields);
      write.flits[1]    = {32'b0, 32'hDEAD_BEEF};
      write.hold_at     = 1;
      write.sink        = 1'b1;
      write.sink_status = power ? STATUS_ABORTED : STATUS_FENCED;
      send_on_vc(write, CtrlVc1);
      wait_head_sent(held, 2000);
      wait_head_sent(write, 2000);
      repeat (30) @(posedge clk_i);

      set_fence(!power, !power);
      repeat (30) @(posedge clk_i);
      hold_release = 1'b1;

      // The held packet's VC and the write's VC take new packets, which are sunk
      packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, 5, new_tag(), $urandom);
      send_on_vc(packet, ScanVc0);
      fields.addr = 12'h004;
      packet = make_packet(VNET_CTRL, MSG_REG_RD, 1, new_tag(), fields);
      send_on_vc(packet, CtrlVc1);
      repeat (40) @(posedge clk_i);
      rx_ready_percent = 100;
      wait_quiet(10000);
      if (rx_packets[VNET_SCAN] - delivered_before != 1 || sunk_expected - sunk_before != 2) begin
        fail($sformatf(
             "%0d SCAN packets delivered and %0d sunk at the fence, want 1 and 2",
             rx_packets[VNET_SCAN] - delivered_before,
             sunk_expected - sunk_before
             ));
      end

      // After the fence the same VCs carry packets as usual
      set_fence(1'b0, 1'b1);
      scan_order_check = 1'b1;
      scan_due.delete();
      delivered_before = rx_packets[VNET_SCAN];
      packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      send_on_vc(packet, ScanVc0);
      packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, 3, new_tag(), $urandom);
      send_on_vc(packet, ScanVc1);
      send_reg(1'b0, 12'h00C);
      fields.addr = 12'h00C;
      packet = make_packet(VNET_CTRL, MSG_REG_RD, 1, new_tag(), fields);
      send_on_vc(packet, CtrlVc1);
      wait_quiet(5000);
      if (rx_packets[VNET_SCAN] - delivered_before != 2) fail("SCAN packets lost after the fence");
    end

    // A fence that starts as a head arrives and ends before the body: sunk to the
    // tail, and so is a register write whose head came before the fence
    phase = "fence at the head";
    begin
      ni_packet        held;
      ni_packet        write;
      ni_packet        packet;
      reg_cmd_fields_t fields;
      int unsigned     delivered_before;
      delivered_before = rx_packets[VNET_SCAN];
      scan_order_check = 1'b0;
      hold_release     = 1'b0;
      fields           = '0;
      fields.addr      = 12'h00C;
      write            = make_packet(VNET_CTRL, MSG_REG_WR, 2, new_tag(), fields);
      write.flits[1]   = {32'b0, 32'h0BAD_F00D};
      write.hold_at    = 1;
      write.sink       = 1'b1;
      send_on_vc(write, CtrlVc1);
      wait_head_sent(write, 2000);
      repeat (10) @(posedge clk_i);
      held                 = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      held.hold_at         = 1;
      held.fence_with_head = 1'b1;
      send_on_vc(held, ScanVc1);
      @(fence_head);
      fence <= 1'b1;
      fenced_expect = 1'b1;
      power_only    = 1'b0;
      scan_snapshot = 1'b1;
      repeat (5) @(posedge clk_i);
      set_fence(1'b0, 1'b1);
      repeat (30) @(posedge clk_i);
      hold_release = 1'b1;
      packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, 6, new_tag(), $urandom);
      send_on_vc(packet, ScanVc1);
      send_reg(1'b0, 12'h00C);
      wait_quiet(5000);
      if (rx_packets[VNET_SCAN] - delivered_before != 1) begin
        fail($sformatf(
             "%0d SCAN packets delivered, want only the one after the fence",
             rx_packets[VNET_SCAN] - delivered_before
             ));
      end
      scan_order_check = 1'b1;
      scan_due.delete();
    end
  endtask

  // ==========================================================================
  // Hub-mode tests
  // ==========================================================================

  task automatic hub_tests();
    phase = "hub pass-through";
    for (int round = 0; round < 2; round++) begin
      if (round == 1) set_backpressure(50);
      for (int i = 0; i < 60; i++) begin
        vnet_e    v;
        ni_packet packet;
        v = vnet_e'($urandom_range(3));
        packet = make_packet(
            v,
            msg_type_e'($urandom),
            (v == VNET_SCAN) ? $urandom_range(
                9, 1
            ) : $urandom_range(
                2, 1
            ),
            new_tag(),
            $urandom
        );
        packet.flits[0] = {$urandom, $urandom};
        packet.flits[0][46:43] = LengthWidth'(packet.flits.size());
        controller_send(packet);
        v = vnet_e'($urandom_range(3));
        packet = make_packet(
            v,
            msg_type_e'($urandom),
            (v == VNET_SCAN) ? $urandom_range(
                9, 1
            ) : $urandom_range(
                2, 1
            ),
            new_tag(),
            $urandom
        );
        packet.flits[0] = {$urandom, $urandom};
        packet.flits[0][46:43] = LengthWidth'(packet.flits.size());
        tx_queue[v].push_back(packet);
        if (i % 4 == 0) repeat ($urandom_range(8)) @(posedge clk_i);
      end
      wait_quiet(40000);
    end
    set_backpressure(100);

    // The older packet waits for credits while the younger leaves. The next
    // head goes to the older packet's buffer, so it waits for that tail.
    phase = "hub two open SCAN packets";
    begin
      ni_packet older;
      ni_packet younger;
      ni_packet next;
      int unsigned base;
      base = VNET_SCAN * VcsPerVnet;
      while (credit_vc.size() != 0) @(posedge clk_i);
      foreach (credit_hold_vc[v]) credit_hold_vc[v] = (v / VcsPerVnet == VNET_SCAN);
      older   = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      younger = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      next    = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      tx_queue[VNET_SCAN].push_back(older);
      tx_queue[VNET_SCAN].push_back(younger);
      tx_queue[VNET_SCAN].push_back(next);
      repeat (40) @(posedge clk_i);
      if (out_credits[base] != 0 || out_credits[base+1] != 0) begin
        fail("two open SCAN packets did not each spend their VC's credits");
      end
      if (tx_current[VNET_SCAN] != next || tx_index[VNET_SCAN] != 0) begin
        fail("third SCAN head taken while both buffers hold packets");
      end
      credit_hold_vc[base+1] = 1'b0;
      repeat (40) @(posedge clk_i);
      if (link_expect[base+1] != null && out_assembly[base+1] != null) begin
        fail("younger SCAN packet did not leave while the older one waited");
      end
      if (tx_current[VNET_SCAN] != next || tx_index[VNET_SCAN] != 0) begin
        fail("SCAN head taken while the buffer in turn holds the older packet");
      end
      credit_hold_vc[base] = 1'b0;
      wait_quiet(2000);
    end

    // CTRL and SCAN together under random credits, with the link shared
    phase = "hub SCAN beside CTRL";
    credit_return_percent = 40;
    for (int i = 0; i < 80; i++) begin
      tx_queue[VNET_SCAN].push_back(make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom));
      if (i % 3 == 0) begin
        tx_queue[VNET_CTRL].push_back(make_packet(VNET_CTRL, MSG_COMPL, $urandom_range(2, 1),
                                                  new_tag(), $urandom));
      end
    end
    wait_quiet(40000);
    set_backpressure(100);
    if (two_open_cycles == 0 || younger_grants == 0 || ctrl_in_gaps == 0) begin
      fail($sformatf(
           "cases not reached: %0d cycles with two open, %0d younger grants, %0d CTRL in gaps",
           two_open_cycles,
           younger_grants,
           ctrl_in_gaps
           ));
    end

    phase = "hub reset under traffic";
    for (int i = 0; i < 10; i++) begin
      ni_packet packet;
      packet = make_packet(VNET_SCAN, MSG_SCAN_DATA, 9, new_tag(), $urandom);
      controller_send(packet);
      packet = make_packet(VNET_CTRL, MSG_COMPL, 1, new_tag(), $urandom);
      tx_queue[VNET_CTRL].push_back(packet);
    end
    repeat (30) @(posedge clk_i);
    do_reset(2);
    first_cycle_flit(make_packet(VNET_CTRL, MSG_REG_RD, 1, new_tag(), $urandom));
    begin
      ni_packet packet;
      packet = make_packet(VNET_RSP, MSG_BOOT_END, 1, new_tag(), $urandom);
      tx_queue[VNET_RSP].push_back(packet);
    end
    wait_quiet(5000);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned seed;

    #1 rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "default";
    void'($urandom(seed));

    fence  = 1'b0;
    pwr_ok = 1'b1;
    foreach (unit_regs[u, r]) unit_regs[u][r] = $urandom;
    foreach (rx_packets[v]) rx_packets[v] = 0;
    credits_seen_ctrl = 0;
    credits_seen_scan = 0;
    fenced_expect     = 1'b0;
    power_only        = 1'b0;
    ctrl_sent         = 0;
    scan_sent         = 0;
    set_backpressure(100);
    reset_inbound();
    reset_outbound();
    reset_streams();
    reset_units();
    reset_controller();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    two_open_cycles = 0;
    younger_grants  = 0;
    ctrl_in_gaps    = 0;
    if (HubMode) hub_tests();
    else if (test_name == "fence") fence_tests();
    else if (test_name == "fence_midpacket") fence_midpacket_tests();
    else cluster_tests();

    phase = "end";
    $display(
        "%s: %0d CTRL and %0d SCAN packets sent, %0d SCAN and %0d RSP delivered, credits CTRL %0d SCAN %0d",
        TestName, ctrl_sent, scan_sent, rx_packets[VNET_SCAN], rx_packets[VNET_RSP],
        credits_seen_ctrl, credits_seen_scan);
    if (HubMode) begin
      $display("%s: %0d cycles with two SCAN packets open, %0d younger grants, %0d CTRL flits in gaps",
               TestName, two_open_cycles, younger_grants, ctrl_in_gaps);
    end
    if (failures == 0) $display("PASS %s %s", TestName, test_name);
    $finish;
  end

endmodule
