// ============================================================================
// hw_rtr_output.sv  Router output port with switch arbiter and credits
// ============================================================================

module hw_rtr_output #(
    parameter int unsigned Vnets = hw_pkg::NumVnets,
    parameter int unsigned Depth = hw_pkg::VcDepth,
    localparam int unsigned Vcs = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned CreditWidth = $clog2(Depth + 1)
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    // Switch allocation
    input  logic                 [hw_pkg::NumPorts-1:0]                           sa_req_i,
    input  logic                 [hw_pkg::NumPorts-1:0][hw_pkg::VcIndexWidth-1:0] sa_out_vc_i,
    input  logic                 [hw_pkg::NumPorts-1:0]                           sa_tail_i,
    output logic                 [hw_pkg::NumPorts-1:0]                           sa_grant_o,
    // Downstream VC given to a head this cycle
    input  logic                 [             Vcs-1:0]                           va_alloc_i,
    output logic                 [             Vcs-1:0]                           free_o,
    output logic                 [             Vcs-1:0]                           busy_o,
    output logic                 [             Vcs-1:0]                           credit_give_o,
    output logic                 [             Vcs-1:0][         CreditWidth-1:0] credit_count_o,
    // Crossbar
    input  hw_pkg::flit_t        [hw_pkg::NumPorts-1:0]                           switch_flit_i,
    output hw_pkg::link_flit_t                                                    out_flit_o,
    input  hw_pkg::link_credit_t                                                  out_credit_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned PortWidth = $clog2(NumPorts);
  localparam int unsigned PortSlots = 2 ** PortWidth;

  // Inputs padded to every index, so that reads stay in range
  logic [PortSlots-1:0][VcIndexWidth-1:0] out_vc_slots;
  logic [PortSlots-1:0] tail_slots;
  flit_t [PortSlots-1:0] flit_slots;

  assign out_vc_slots = (PortSlots * VcIndexWidth)'(sa_out_vc_i);
  assign tail_slots   = PortSlots'(sa_tail_i);
  assign flit_slots   = (PortSlots * FlitWidth)'(switch_flit_i);

  // ==========================================================================
  // Output arbiter
  // ==========================================================================

  logic [PortWidth-1:0] winner;
  logic winner_valid;
  logic [VcIndexWidth-1:0] winner_vc;
  logic winner_tail;

  hw_rr_arb #(
      .Num(NumPorts)
  ) u_switch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (sa_req_i),
      .advance_i(1'b1),
      .grant_o  (sa_grant_o),
      .index_o  (winner),
      .valid_o  (winner_valid)
  );

  assign winner_vc   = out_vc_slots[winner];
  assign winner_tail = tail_slots[winner];

  // ==========================================================================
  // Credits and VC ownership
  // ==========================================================================

  logic [Vcs-1:0] take;
  logic [Vcs-1:0] release_vc;
  logic [Vcs-1:0] full, count_full, last_credit;
  logic [Vcs-1:0] available;
  logic [Vcs-1:0] busy_q, busy_d;

  for (genvar v = 0; v < Vcs; v++) begin : gen_credit
    assign take[v] = winner_valid && (winner_vc == VcIndexWidth'(v));
    assign release_vc[v] = take[v] && winner_tail;
    assign credit_give_o[v] = out_credit_i.valid && (out_credit_i.vc == VcIndexWidth'(v));
    assign last_credit[v] = credit_give_o[v] && (credit_count_o[v] == CreditWidth'(Depth - 1));
    hw_credit_cnt #(
        .Credits(Depth)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .take_i     (take[v]),
        .give_i     (credit_give_o[v]),
        .available_o(available[v]),
        .full_o     (count_full[v]),
        .count_o    (credit_count_o[v])
    );
  end

  // A VC is busy from its allocation until its tail is sent
  assign busy_d = (busy_q | va_alloc_i) & ~release_vc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end
  assign full   = count_full | last_credit;
  assign free_o = ~busy_q & full;
  assign busy_o = busy_q;

  // ==========================================================================
  // Crossbar and link register
  // ==========================================================================

  logic xbar_valid_q;
  logic [PortWidth-1:0] xbar_sel_q;
  link_flit_t out_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xbar_valid_q <= 1'b0;
      xbar_sel_q   <= '0;
      out_flit_q   <= '0;
    end else begin
      xbar_valid_q     <= winner_valid;
      xbar_sel_q       <= winner;
      out_flit_q.valid <= xbar_valid_q;
      if (xbar_valid_q) begin
        out_flit_q.flit <= flit_slots[xbar_sel_q];
      end
    end
  end

  assign out_flit_o = out_flit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(OutCreditOnSend_A, (take & ~available) == '0)
  `HW_ASSERT(OutAllocFree_A, (va_alloc_i & ~free_o) == '0)
  `HW_ASSERT(OutSendOnOwned_A, (take & ~busy_q) == '0)
  if (Vcs < NumVcs) begin : gen_range_check
    `HW_ASSERT(OutCreditVcInRange_A, out_credit_i.valid |-> out_credit_i.vc < VcIndexWidth'(Vcs))
    `HW_ASSERT(OutWinnerVcInRange_A, winner_valid |-> winner_vc < VcIndexWidth'(Vcs))
  end
  `HW_ASSERT_KNOWN(OutFlitValidKnown_A, out_flit_o.valid)

endmodule
