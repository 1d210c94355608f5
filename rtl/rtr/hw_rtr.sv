// ============================================================================
// hw_rtr.sv  Five-port virtual-channel router with lookahead bypass
// ============================================================================

module hw_rtr #(
    parameter int unsigned Vnets = hw_pkg::NumVnets,
    parameter int unsigned Depth = hw_pkg::VcDepth
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                 [hw_pkg::CoordWidth-1:0] x_i,
    input  logic                 [hw_pkg::CoordWidth-1:0] y_i,
    input  hw_pkg::link_la_t     [  hw_pkg::NumPorts-1:0] in_la_i,
    input  hw_pkg::link_flit_t   [  hw_pkg::NumPorts-1:0] in_flit_i,
    output hw_pkg::link_credit_t [  hw_pkg::NumPorts-1:0] in_credit_o,
    output hw_pkg::link_la_t     [  hw_pkg::NumPorts-1:0] out_la_o,
    output hw_pkg::link_flit_t   [  hw_pkg::NumPorts-1:0] out_flit_o,
    input  hw_pkg::link_credit_t [  hw_pkg::NumPorts-1:0] out_credit_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned Vcs = Vnets * VcsPerVnet;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);

  // Output state to inputs
  logic [NumPorts-1:0][Vnets-1:0] queue_ready;
  logic [NumPorts-1:0][Vnets-1:0] queue_return;
  logic [NumPorts-1:0][Vcs-1:0] out_busy;
  logic [NumPorts-1:0][Vcs-1:0] credit_give;
  logic [NumPorts-1:0][Vcs-1:0][CreditWidth-1:0] credit_count;
  logic [NumPorts-1:0][Vcs-1:0] credit_some;

  // Switch requests by input
  logic [NumPorts-1:0] req;
  port_e [NumPorts-1:0] req_port;
  logic [NumPorts-1:0] req_head;
  logic [NumPorts-1:0] req_tail;
  logic [NumPorts-1:0][VcIndexWidth-1:0] req_vc;
  endpoint_t [NumPorts-1:0] req_dst;
  logic [NumPorts-1:0] grant;
  logic [NumPorts-1:0] grant_vc;
  flit_t [NumPorts-1:0] switch_flit;

  // Requests by output, input
  logic [NumPorts-1:0][NumPorts-1:0] out_req;
  logic [NumPorts-1:0][NumPorts-1:0] out_grant;
  logic [NumPorts-1:0] out_grant_vc;

  // VC ownership
  logic [NumPorts-1:0][Vcs-1:0] owner_active;
  port_e [NumPorts-1:0][Vcs-1:0] owner_port;
  logic [NumPorts-1:0][Vcs-1:0] owner_vc;

  // ==========================================================================
  // Input units
  // ==========================================================================

  for (genvar i = 0; i < NumPorts; i++) begin : gen_input
    hw_rtr_input #(
        .Vnets(Vnets),
        .Depth(Depth)
    ) u_input (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .x_i           (x_i),
        .y_i           (y_i),
        .in_la_i       (in_la_i[i]),
        .in_flit_i     (in_flit_i[i]),
        .in_credit_o   (in_credit_o[i]),
        .queue_ready_i (queue_ready),
        .queue_return_i(queue_return),
        .credit_give_i (credit_give),
        .credit_count_i(credit_count),
        .credit_some_i (credit_some),
        .req_o         (req[i]),
        .req_port_o    (req_port[i]),
        .req_head_o    (req_head[i]),
        .req_tail_o    (req_tail[i]),
        .req_vc_o      (req_vc[i]),
        .req_dst_o     (req_dst[i]),
        .grant_i       (grant[i]),
        .grant_vc_i    (grant_vc[i]),
        .switch_flit_o (switch_flit[i]),
        .owner_active_o(owner_active[i]),
        .owner_port_o  (owner_port[i]),
        .owner_vc_o    (owner_vc[i])
    );
  end

  // ==========================================================================
  // Output units
  // ==========================================================================

  always_comb begin
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned i = 0; i < NumPorts; i++) begin
        out_req[o][i] = req[i] && (req_port[i] == port_e'(o));
      end
    end
  end

  // Grant back to inputs
  always_comb begin
    grant    = '0;
    grant_vc = '0;
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned i = 0; i < NumPorts; i++) begin
        if (out_grant[o][i]) begin
          grant[i]    = 1'b1;
          grant_vc[i] = out_grant_vc[o];
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : gen_output
    hw_rtr_output #(
        .Vnets(Vnets),
        .Depth(Depth),
        .Port (port_e'(o))
    ) u_output (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .x_i           (x_i),
        .y_i           (y_i),
        .req_i         (out_req[o]),
        .head_i        (req_head),
        .tail_i        (req_tail),
        .vc_i          (req_vc),
        .dst_i         (req_dst),
        .grant_o       (out_grant[o]),
        .grant_vc_o    (out_grant_vc[o]),
        .queue_ready_o (queue_ready[o]),
        .queue_return_o(queue_return[o]),
        .busy_o        (out_busy[o]),
        .credit_give_o (credit_give[o]),
        .credit_count_o(credit_count[o]),
        .credit_some_o (credit_some[o]),
        .switch_flit_i (switch_flit),
        .out_la_o      (out_la_o[o]),
        .out_flit_o    (out_flit_o[o]),
        .out_credit_i  (out_credit_i[o])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Holders of downstream VCs
  logic [NumPorts-1:0][Vcs-1:0][NumPorts*Vcs-1:0] holders;

  always_comb begin
    holders = '0;
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned w = 0; w < Vcs; w++) begin
        for (int unsigned i = 0; i < NumPorts; i++) begin
          for (int unsigned v = 0; v < Vcs; v++) begin
            holders[o][w][i*Vcs+v] = owner_active[i][v] && owner_port[i][v] == port_e'(o)
                && (v / VcsPerVnet == w / VcsPerVnet) && owner_vc[i][v] == 1'(w % VcsPerVnet);
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : gen_check
    `HW_ASSERT(RtrOneSwitchGrant_A, $onehot0(out_grant[o]))
    for (genvar w = 0; w < Vcs; w++) begin : gen_vc
      `HW_ASSERT(RtrVcOneOwner_A, $onehot0(holders[o][w]))
      `HW_ASSERT(RtrVcBusyOwned_A, out_busy[o][w] == (holders[o][w] != '0))
      `HW_ASSERT(RtrCreditInRange_A, credit_count[o][w] <= CreditWidth'(Depth))
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : gen_input_check
    logic [NumPorts-1:0] granted_by;

    for (genvar o = 0; o < NumPorts; o++) begin : gen_output
      assign granted_by[o] = out_grant[o][i];
    end

    `HW_ASSERT(RtrInputOneGrant_A, $onehot0(granted_by))
  end

endmodule
