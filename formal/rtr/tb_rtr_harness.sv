// ============================================================================
// tb_rtr_harness.sv  Random run of the router proof harnesses
// ============================================================================

module tb_rtr_harness;

  import hw_pkg::*;

  localparam int unsigned Vnets = 1;
  localparam int unsigned Vcs = Vnets * VcsPerVnet;
  localparam int unsigned VcWidth = $clog2(Vcs);
  localparam int unsigned NiVcWidth = $clog2(NumVcs);
  localparam int unsigned PairSinks = 2 * NumPorts - 1;
  localparam int unsigned NiSinks = NumPorts - 1;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinFlits = Cycles / 20;

  logic clk;
  logic rst_n;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Harnesses
  // ==========================================================================

  logic [1:0] src_want;
  logic [1:0][VcWidth-1:0] src_vc;
  flit_type_e [1:0] src_type;
  logic [1:0][PayloadWidth-1:0] src_payload;
  port_e [1:0] src_port;
  logic [PairSinks-1:0] sink_want;
  logic [PairSinks-1:0][VcWidth-1:0] sink_vc;

  hw_rtr_single #(
      .Vnets(Vnets)
  ) u_single (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .src_want_i   (src_want),
      .src_vc_i     (src_vc),
      .src_type_i   (src_type),
      .src_payload_i(src_payload),
      .src_port_i   (src_port),
      .sink_want_i  (sink_want[NumPorts-1:0]),
      .sink_vc_i    (sink_vc[NumPorts-1:0])
  );

  hw_rtr_pair #(
      .Vnets(Vnets)
  ) u_pair (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .src_want_i   (src_want),
      .src_vc_i     (src_vc),
      .src_type_i   (src_type),
      .src_payload_i(src_payload),
      .src_port_i   (src_port),
      .sink_want_i  (sink_want),
      .sink_vc_i    (sink_vc)
  );

  logic ni_src_want;
  logic [NiVcWidth-1:0] ni_src_vc;
  flit_type_e ni_src_type;
  logic [PayloadWidth-1:0] ni_src_payload;
  port_e ni_src_port;
  logic [NiSinks-1:0] ni_sink_want;
  logic [NiSinks-1:0][NiVcWidth-1:0] ni_sink_vc;
  logic [NumVnets-1:0] rx_ready;
  logic req_valid;
  logic req_tail;
  logic [PayloadWidth-1:0] req_payload;
  logic [NumUnits-1:0] cmd_ready;
  logic [NumUnits-1:0] msg_valid;
  msg_t [NumUnits-1:0] msg;

  hw_rtr_ni u_ni (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .src_want_i    (ni_src_want),
      .src_vc_i      (ni_src_vc),
      .src_type_i    (ni_src_type),
      .src_payload_i (ni_src_payload),
      .src_port_i    (ni_src_port),
      .sink_want_i   (ni_sink_want),
      .sink_vc_i     (ni_sink_vc),
      .rx_ready_i    (rx_ready),
      .req_valid_i   (req_valid),
      .req_tail_i    (req_tail),
      .req_payload_i (req_payload),
      .cmd_ready_i   (cmd_ready),
      .msg_valid_i   (msg_valid),
      .msg_i         (msg),
      .scan_release_i(1'b0),
      .reg_rsp_i     ('0),
      .fence_i       (1'b0),
      .pwr_ok_i      (1'b1)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [PayloadWidth-1:0] random_payload();
    return {$urandom, $urandom};
  endfunction

  // The controller and allocator endpoints exist only at router (0,0)
  function automatic logic [PayloadWidth-1:0] random_head();
    head_t head;
    head = head_t'(random_payload());
    if (head.dst.port == EP_CTRL || head.dst.port == EP_ALLOC) begin
      head.dst.x = '0;
      head.dst.y = '0;
    end
    return PayloadWidth'(head);
  endfunction

  // Lookahead port of a head entering the router at (1,1), by XY routing
  function automatic port_e route_at_one_one(logic [PayloadWidth-1:0] payload);
    head_t head;
    head = head_t'(payload);
    if (head.dst.x > 2'd1) return PORT_EAST;
    if (head.dst.x < 2'd1) return PORT_WEST;
    if (head.dst.y > 2'd1) return PORT_NORTH;
    if (head.dst.y < 2'd1) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  // Held until taken, as the NI's client interfaces require. A REQ packet
  // has at most 2 flits, the depth of the NI's REQ queue.
  logic req_taken;
  logic req_second;
  logic [NumUnits-1:0] msg_taken;

  always @(posedge clk) begin
    req_taken <= u_ni.req_push;
    msg_taken <= msg_valid & u_ni.msg_ready;
    if (!rst_n) begin
      req_second <= 1'b0;
    end else if (u_ni.req_push) begin
      req_second <= !req_tail;
    end
  end

  always @(negedge clk) begin
    head_t head;
    for (int s = 0; s < 2; s++) begin
      src_want[s] <= ($urandom_range(3, 0) != 0);
      src_vc[s]   <= VcWidth'($urandom_range(Vcs - 1, 0));
      src_type[s] <= flit_type_e'(2'($urandom_range(3, 0)));
      head = head_t'(random_head());
      src_payload[s] <= PayloadWidth'(head);
      src_port[s]    <= route_at_one_one(PayloadWidth'(head));
    end
    for (int k = 0; k < PairSinks; k++) begin
      sink_want[k] <= ($urandom_range(2, 0) != 0);
      sink_vc[k]   <= VcWidth'($urandom_range(Vcs - 1, 0));
    end

    // CTRL packets for the NI's own cluster are turned away, because the
    // controller's end-to-end credits that bound them are not modelled here
    ni_src_want <= ($urandom_range(3, 0) != 0);
    ni_src_vc   <= NiVcWidth'($urandom_range(NumVcs - 1, 0));
    ni_src_type <= flit_type_e'(2'($urandom_range(3, 0)));
    head = head_t'(random_head());
    if ($urandom_range(1, 0) == 0) begin
      head.dst = '{x: 2'd1, y: 2'd1, port: EP_CLUSTER};
    end
    if (head.dst.x == 2'd1 && head.dst.y == 2'd1) begin
      if (ni_src_vc < NiVcWidth'(VcsPerVnet)) begin
        head.dst.x = 2'd0;
      end
    end
    ni_src_payload <= PayloadWidth'(head);
    ni_src_port    <= route_at_one_one(PayloadWidth'(head));
    for (int k = 0; k < NiSinks; k++) begin
      ni_sink_want[k] <= ($urandom_range(2, 0) != 0);
      ni_sink_vc[k]   <= NiVcWidth'($urandom_range(NumVcs - 1, 0));
    end
    for (int v = 0; v < NumVnets; v++) begin
      rx_ready[v] <= ($urandom_range(3, 0) != 0);
    end
    for (int u = 0; u < NumUnits; u++) begin
      cmd_ready[u] <= ($urandom_range(1, 0) != 0);
    end

    if (!rst_n) begin
      req_valid   <= 1'b0;
      req_tail    <= 1'b0;
      req_payload <= '0;
    end else if (!req_valid || req_taken) begin
      req_valid   <= ($urandom_range(3, 0) == 0);
      req_tail    <= ($urandom_range(1, 0) == 0) || (u_ni.req_push ? !req_tail : req_second);
      req_payload <= random_head();
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (!rst_n) begin
        msg_valid[u] <= 1'b0;
        msg[u]       <= '0;
      end else if (u != UNIT_REGS && (!msg_valid[u] || msg_taken[u])) begin
        msg_valid[u]    <= ($urandom_range(7, 0) == 0);
        msg[u]          <= '0;
        msg[u].mtype    <= MSG_MBIST_FAIL;
        msg[u].fields   <= $urandom;
        msg[u].has_data <= ($urandom_range(1, 0) == 0);
        msg[u].data     <= random_payload();
      end
    end
  end

  // ==========================================================================
  // Traffic counts, against a run that moves nothing
  // ==========================================================================

  int unsigned pair_flits;
  int unsigned single_flits;
  int unsigned ni_in_flits;
  int unsigned ni_out_flits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_pair.u_b.in_flit_i[PORT_WEST].valid) pair_flits <= pair_flits + 1;
      if (u_single.out_flit[PORT_EAST].valid) single_flits <= single_flits + 1;
      if (u_ni.out_flit[PORT_LOCAL].valid) ni_in_flits <= ni_in_flits + 1;
      if (u_ni.in_flit[PORT_LOCAL].valid) ni_out_flits <= ni_out_flits + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    pair_flits = 0;
    single_flits = 0;
    ni_in_flits = 0;
    ni_out_flits = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("flits: pair link %0d, single east %0d, into NI %0d, out of NI %0d", pair_flits,
             single_flits, ni_in_flits, ni_out_flits);
    if (pair_flits < MinFlits || single_flits < MinFlits || ni_in_flits < MinFlits
        || ni_out_flits < MinFlits) begin
      $error("too few flits in %0d cycles", Cycles);
      $display("FAIL tb_rtr_harness: too few flits");
    end else begin
      $display("PASS tb_rtr_harness: %0d cycles", Cycles);
    end
    $finish;
  end

endmodule
