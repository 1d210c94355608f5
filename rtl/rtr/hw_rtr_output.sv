// ============================================================================
// hw_rtr_output.sv  Router output port with VC selection and credits
// ============================================================================

module hw_rtr_output #(
    parameter int unsigned Vnets = hw_pkg::NumVnets,
    parameter int unsigned Depth = hw_pkg::VcDepth,
    parameter hw_pkg::port_e Port = hw_pkg::PORT_LOCAL,
    localparam int unsigned Vcs = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned CreditWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [hw_pkg::CoordWidth-1:0] x_i,
    input logic [hw_pkg::CoordWidth-1:0] y_i,
    // Switch requests bound here
    input logic [hw_pkg::NumPorts-1:0] req_i,
    input logic [hw_pkg::NumPorts-1:0] head_i,
    input logic [hw_pkg::NumPorts-1:0] tail_i,
    input logic [hw_pkg::NumPorts-1:0][hw_pkg::VcIndexWidth-1:0] vc_i,
    input hw_pkg::endpoint_t [hw_pkg::NumPorts-1:0] dst_i,
    output logic [hw_pkg::NumPorts-1:0] grant_o,
    output logic grant_vc_o,
    // Downstream VC state
    output logic [Vnets-1:0] queue_ready_o,
    output logic [Vnets-1:0] queue_return_o,
    output logic [Vcs-1:0] busy_o,
    output logic [Vcs-1:0] credit_give_o,
    output logic [Vcs-1:0][CreditWidth-1:0] credit_count_o,
    output logic [Vcs-1:0] credit_some_o,
    // Crossbar and link
    input hw_pkg::flit_t [hw_pkg::NumPorts-1:0] switch_flit_i,
    output hw_pkg::link_la_t out_la_o,
    output hw_pkg::link_flit_t out_flit_o,
    input hw_pkg::link_credit_t out_credit_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned PortWidth = $clog2(NumPorts);
  localparam int unsigned PortSlots = 2 ** PortWidth;
  localparam int unsigned VcWidth = $clog2(Vcs);
  localparam int unsigned VnetWidth = VcIndexWidth - 1;
  localparam int unsigned QueueCountWidth = $clog2(VcsPerVnet + 1);

  typedef enum logic [1:0] {
    OUT_FREE  = 2'd0,
    OUT_HELD  = 2'd1,
    OUT_DRAIN = 2'd2
  } out_state_e;

  // Inputs padded to index range
  logic [PortSlots-1:0] head_slots;
  logic [PortSlots-1:0] tail_slots;
  logic [PortSlots-1:0][VcIndexWidth-1:0] vc_slots;
  endpoint_t [PortSlots-1:0] dst_slots;
  flit_t [PortSlots-1:0] flit_slots;

  assign head_slots = PortSlots'(head_i);
  assign tail_slots = PortSlots'(tail_i);
  assign vc_slots   = (PortSlots * VcIndexWidth)'(vc_i);
  assign dst_slots  = (PortSlots * $bits(endpoint_t))'(dst_i);
  assign flit_slots = (PortSlots * FlitWidth)'(switch_flit_i);

  // ==========================================================================
  // Output arbiter
  // ==========================================================================

  logic [PortWidth-1:0] winner;
  logic winner_valid;
  logic winner_head;
  logic winner_tail;
  logic [VnetWidth-1:0] winner_vnet;

  hw_rr_arb #(
      .Num(NumPorts)
  ) u_switch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(1'b1),
      .grant_o  (grant_o),
      .index_o  (winner),
      .valid_o  (winner_valid)
  );

  assign winner_head = head_slots[winner];
  assign winner_tail = tail_slots[winner];
  assign winner_vnet = vc_slots[winner][VcIndexWidth-1:1];

  // ==========================================================================
  // VC selection
  // ==========================================================================

  // Free-VC queues, oldest first
  logic [Vnets-1:0][VcsPerVnet-1:0] queue_q, queue_d;
  logic [Vnets-1:0][QueueCountWidth-1:0] queue_count_q, queue_count_d;
  logic [Vcs-1:0] push;
  logic [Vnets-1:0] pop;
  logic selected;
  logic [VcWidth-1:0] take_vc;
  logic [Vcs-1:0] take;

  // Queue heads, padded to networks
  localparam int unsigned VnetSlots = 2 ** VnetWidth;

  logic [VnetSlots-1:0][VcsPerVnet-1:0] queue_slots;
  logic [VnetSlots-1:0][QueueCountWidth-1:0] queue_count_slots;

  assign queue_slots = (VnetSlots * VcsPerVnet)'(queue_q);
  assign queue_count_slots = (VnetSlots * QueueCountWidth)'(queue_count_q);
  assign selected = winner_head ? queue_slots[winner_vnet][0] : vc_slots[winner][0];
  assign take_vc = VcWidth'({winner_vnet, selected});
  assign grant_vc_o = selected;

  for (genvar n = 0; n < Vnets; n++) begin : gen_pop
    assign pop[n] = winner_valid && winner_head && (winner_vnet == VnetWidth'(n));
    assign queue_ready_o[n] = queue_count_q[n] != '0;
    assign queue_return_o[n] = (queue_count_q[n] != '0) || (push[n*VcsPerVnet+:VcsPerVnet] != '0);
  end

  always_comb begin
    queue_d = queue_q;
    queue_count_d = queue_count_q;
    for (int unsigned n = 0; n < Vnets; n++) begin
      if (pop[n]) begin
        for (int unsigned k = 0; k + 1 < VcsPerVnet; k++) begin
          queue_d[n][k] = queue_q[n][k+1];
        end
        queue_count_d[n] = queue_count_d[n] - 1'b1;
      end
      // Lower VC first on ties
      for (int unsigned k = 0; k < VcsPerVnet; k++) begin
        if (push[n*VcsPerVnet+k]) begin
          for (int unsigned p = 0; p < VcsPerVnet; p++) begin
            if (queue_count_d[n] == QueueCountWidth'(p)) begin
              queue_d[n][p] = 1'(k);
            end
          end
          queue_count_d[n] = queue_count_d[n] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < Vnets; n++) begin
        for (int unsigned k = 0; k < VcsPerVnet; k++) begin
          queue_q[n][k] <= 1'(k);
        end
        queue_count_q[n] <= QueueCountWidth'(VcsPerVnet);
      end
    end else begin
      queue_q       <= queue_d;
      queue_count_q <= queue_count_d;
    end
  end

  // ==========================================================================
  // Credits and downstream VC state
  // ==========================================================================

  out_state_e [Vcs-1:0] vc_state_q, vc_state_d;
  logic [Vcs-1:0] count_full;
  logic [Vcs-1:0] last_credit;
  logic [Vcs-1:0] available;

  for (genvar w = 0; w < Vcs; w++) begin : gen_credit
    assign take[w] = winner_valid && (take_vc == VcWidth'(w));
    assign credit_give_o[w] = out_credit_i.valid && (out_credit_i.vc == VcIndexWidth'(w));
    assign last_credit[w] = credit_give_o[w] && (credit_count_o[w] == CreditWidth'(Depth - 1));
    assign push[w] = (vc_state_q[w] == OUT_DRAIN) && (count_full[w] || last_credit[w]);
    assign busy_o[w] = vc_state_q[w] == OUT_HELD;

    hw_credit_cnt #(
        .Credits(Depth)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .take_i     (take[w]),
        .give_i     (credit_give_o[w]),
        .available_o(available[w]),
        .full_o     (count_full[w]),
        .count_o    (credit_count_o[w])
    );
  end

  // Registered nonempty for bypass
  logic [Vcs-1:0] credit_some_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_some_q <= '1;
    end else begin
      for (int unsigned w = 0; w < Vcs; w++) begin
        credit_some_q[w] <= credit_give_o[w] || (credit_count_o[w] > CreditWidth'(1))
            || (credit_count_o[w] == CreditWidth'(1) && !take[w]);
      end
    end
  end

  assign credit_some_o = credit_some_q;

  // Owned from head to tail grant, then drained until every credit is back.
  always_comb begin
    vc_state_d = vc_state_q;
    for (int unsigned w = 0; w < Vcs; w++) begin
      if (take[w] && winner_tail) begin
        vc_state_d[w] = OUT_DRAIN;
      end else if (take[w] && winner_head) begin
        vc_state_d[w] = OUT_HELD;
      end else if (push[w]) begin
        vc_state_d[w] = OUT_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc_state_q <= {Vcs{OUT_FREE}};
    end else begin
      vc_state_q <= vc_state_d;
    end
  end

  // ==========================================================================
  // Next-hop route
  // ==========================================================================

  logic [CoordWidth-1:0] next_x;
  logic [CoordWidth-1:0] next_y;
  logic to_endpoint;
  port_e next_route;
  port_e next_port;
  port_e [Vcs-1:0] packet_port_q;

  always_comb begin
    next_x = x_i;
    next_y = y_i;
    unique case (Port)
      PORT_EAST:  next_x = x_i + 1'b1;
      PORT_WEST:  next_x = x_i - 1'b1;
      PORT_NORTH: next_y = y_i + 1'b1;
      PORT_SOUTH: next_y = y_i - 1'b1;
      default: begin
      end
    endcase
  end

  // Endpoint ports at the edge
  assign to_endpoint = (Port == PORT_LOCAL)
      || (Port == PORT_WEST && x_i == '0)
      || (Port == PORT_SOUTH && y_i == '0);

  hw_rtr_route u_next_route (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (next_x),
      .y_i    (next_y),
      .valid_i(winner_valid && winner_head && !to_endpoint),
      .dst_i  (dst_slots[winner]),
      .port_o (next_route)
  );

  assign next_port = to_endpoint ? PORT_LOCAL : (winner_head ? next_route : packet_port_q[take_vc]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_port_q <= {Vcs{PORT_LOCAL}};
    end else if (winner_valid && winner_head) begin
      packet_port_q[take_vc] <= next_port;
    end
  end

  // ==========================================================================
  // Lookahead, crossbar and link register
  // ==========================================================================

  link_la_t out_la_q;
  logic xbar_valid_q;
  logic [PortWidth-1:0] xbar_sel_q;
  link_flit_t out_flit_q;
  flit_t xbar_flit;
  head_t xbar_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_la_q     <= '0;
      xbar_valid_q <= 1'b0;
      xbar_sel_q   <= '0;
    end else begin
      out_la_q.valid <= winner_valid;
      if (winner_valid) begin
        out_la_q.ftype <= flit_type_e'({winner_tail, winner_head});
        out_la_q.vnet  <= vnet_e'(winner_vnet);
        out_la_q.vc    <= selected;
        out_la_q.port  <= next_port;
      end
      xbar_valid_q <= winner_valid;
      xbar_sel_q   <= winner;
    end
  end

  // Lookahead matches crossbar flit
  always_comb begin
    xbar_flit = flit_slots[xbar_sel_q];
    xbar_head = head_t'(xbar_flit.payload);
    xbar_head.la_port = out_la_q.port;
    xbar_flit.ctrl.vc = out_la_q.vc;
    if (out_la_q.ftype[0]) begin
      xbar_flit.payload = xbar_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_flit_q <= '0;
    end else begin
      out_flit_q.valid <= xbar_valid_q;
      if (xbar_valid_q) begin
        out_flit_q.flit <= xbar_flit;
      end
    end
  end

  assign out_la_o   = out_la_q;
  assign out_flit_o = out_flit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [Vnets-1:0] queue_ok;

  // Open packet per downstream VC
  logic [  Vcs-1:0] sent_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_open_q <= '0;
    end else if (winner_valid) begin
      sent_open_q[take_vc] <= !winner_tail;
    end
  end

  for (genvar n = 0; n < Vnets; n++) begin : gen_queue_check
    logic [VcsPerVnet-1:0] free_here;

    for (genvar k = 0; k < VcsPerVnet; k++) begin : gen_vc
      assign free_here[k] = vc_state_q[n*VcsPerVnet+k] == OUT_FREE;
    end

    // Queue holds free VCs once
    assign queue_ok[n] = (queue_count_q[n] == QueueCountWidth'($countones(
        free_here
    ))) && (queue_count_q[n] < QueueCountWidth'(2) || queue_q[n][0] != queue_q[n][1]) &&
        (queue_count_q[n] == '0 || free_here[queue_q[n][0]]) &&
        (queue_count_q[n] < QueueCountWidth'(2) || free_here[queue_q[n][1]]);
  end

  `HW_ASSERT(OutCreditOnSend_A, (take & ~available) == '0)
  `HW_ASSERT(OutHeadOnFree_A, winner_valid && winner_head |-> queue_count_slots[winner_vnet] != '0)
  `HW_ASSERT(OutFreeVcFull_A, winner_valid && winner_head |-> count_full[take_vc])
  `HW_ASSERT(OutSendOnHeld_A, winner_valid && !winner_head |-> vc_state_q[take_vc] == OUT_HELD)
  `HW_ASSERT(OutQueueMatchesFree_A, &queue_ok)
  `HW_ASSERT(OutNoInterleave_A, winner_valid |-> winner_head == !sent_open_q[take_vc])
  for (genvar w = 0; w < Vcs; w++) begin : gen_some_check
    `HW_ASSERT(OutCreditSomeMatches_A, credit_some_q[w] == (credit_count_o[w] != '0))
  end
  if (Vcs < NumVcs) begin : gen_range_check
    `HW_ASSERT(OutCreditVcInRange_A, out_credit_i.valid |-> out_credit_i.vc < VcIndexWidth'(Vcs))
    `HW_ASSERT(OutWinnerVnetInRange_A, winner_valid |-> winner_vnet < VnetWidth'(Vnets))
  end
  `HW_ASSERT_KNOWN(OutFlitValidKnown_A, out_flit_o.valid)
  `HW_ASSERT_KNOWN(OutLookaheadValidKnown_A, out_la_o.valid)

endmodule
