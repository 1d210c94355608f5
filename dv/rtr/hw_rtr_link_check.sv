// ============================================================================
// hw_rtr_link_check.sv  Credit and packet checks on one link direction
// ============================================================================

module hw_rtr_link_check #(
    parameter  int unsigned Vcs        = hw_pkg::NumVcs,
    parameter  int unsigned Depth      = hw_pkg::VcDepth,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned Stages     = 3
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    // Upstream credit counters, and the packet state after its last flit that took a credit
    input logic                 [   Vcs-1:0][CountWidth-1:0] credit_count_i,
    input logic                 [   Vcs-1:0]                 sent_open_i,
    // Flits on their way to the downstream input, the one in its link register first
    input logic                 [Stages-1:0]                 stage_valid_i,
    input hw_pkg::flit_ctrl_t   [Stages-1:0]                 stage_ctrl_i,
    // Stage still holds its credit, which a bypassed flit in the link register has returned
    input logic                 [Stages-1:0]                 stage_hold_i,
    // Lookahead beside each stage, where the link carries one
    input logic                 [Stages-1:0]                 stage_la_known_i,
    input hw_pkg::link_la_t     [Stages-1:0]                 stage_la_i,
    // Port of the last head sent on each VC and the downstream route register, where kept
    input logic                                              port_known_i,
    input hw_pkg::port_e        [   Vcs-1:0]                 sent_port_i,
    input hw_pkg::port_e        [   Vcs-1:0]                 route_i,
    // Downstream buffers, and the packet state written into them
    input logic                 [   Vcs-1:0][CountWidth-1:0] buffer_count_i,
    input logic                 [   Vcs-1:0]                 buffer_open_i,
    input hw_pkg::link_credit_t                              credit_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned TotalWidth = CountWidth + 3;

  // Packet state of each VC as written into the downstream buffer
  logic [Vcs-1:0] open_q;
  logic [Vcs-1:0] conserved;
  logic [Vcs-1:0] head_write;
  logic [Vcs-1:0] lemma_ok;
  logic [Stages-1:0] stage_in_range;
  logic [Stages-1:0] stage_la_ok;

  for (genvar k = 0; k < Stages; k++) begin : gen_range
    assign stage_in_range[k] = !stage_valid_i[k]
        || int'({stage_ctrl_i[k].vnet, stage_ctrl_i[k].vc}) < Vcs;
    assign stage_la_ok[k] = !stage_la_known_i[k]
        || ((stage_la_i[k].valid == stage_valid_i[k])
            && (!stage_valid_i[k]
                || (stage_la_i[k].ftype == stage_ctrl_i[k].ftype
                    && stage_la_i[k].vnet == stage_ctrl_i[k].vnet
                    && stage_la_i[k].vc == stage_ctrl_i[k].vc)));
  end

  for (genvar w = 0; w < Vcs; w++) begin : gen_vc
    logic [Stages-1:0] here;
    logic [Stages-1:0] head;
    logic [Stages-1:0] tail;
    logic [Stages-1:0] framed;
    logic [Stages-1:0] alone;
    logic [Stages:0] open_before;
    port_e [Stages:0] port_before;
    logic [Stages-1:0] port_ok;
    logic credit_here;
    logic [TotalWidth-1:0] total;

    assign credit_here = credit_i.valid && credit_i.vc == VcIndexWidth'(w);
    assign open_before[0] = open_q[w];
    assign port_before[0] = route_i[w];

    for (genvar k = 0; k < Stages; k++) begin : gen_stage
      assign here[k] = stage_valid_i[k]
          && {stage_ctrl_i[k].vnet, stage_ctrl_i[k].vc} == VcIndexWidth'(w);
      assign head[k] = stage_ctrl_i[k].ftype[0];
      assign tail[k] = stage_ctrl_i[k].ftype[1];
      assign open_before[k+1] = here[k] ? !tail[k] : open_before[k];

      // A lookahead's port is its head's, kept by the sender and the receiver alike
      logic la_here;

      assign la_here = stage_la_known_i[k] && stage_la_i[k].valid
          && {stage_la_i[k].vnet, stage_la_i[k].vc} == VcIndexWidth'(w);
      assign port_before[k+1] = (la_here && stage_la_i[k].ftype[0]) ? stage_la_i[k].port
                                                                    : port_before[k];
      assign port_ok[k] = !la_here || stage_la_i[k].ftype[0] || stage_la_i[k].port == port_before[k];

      // Each flit starts a packet exactly when none is open ahead of it, and
      // a head finds nothing of its VC ahead of it, because its VC was given
      // out only with every credit back
      assign framed[k] = !here[k] || (head[k] == !open_before[k]);
      if (k == 0) begin : gen_first
        assign alone[k] = !(here[k] && head[k] && stage_hold_i[k])
            || (buffer_count_i[w] == '0 && !credit_here);
      end else begin : gen_later
        assign alone[k] = !(here[k] && head[k])
            || (here[k-1:0] == '0 && buffer_count_i[w] == '0 && !credit_here);
      end
    end

    always_comb begin
      total = TotalWidth'(credit_count_i[w]) + TotalWidth'(buffer_count_i[w])
          + TotalWidth'(credit_here);
      for (int k = 0; k < Stages; k++) begin
        total = total + TotalWidth'(here[k] && stage_hold_i[k]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[w] <= 1'b0;
      end else if (here[0]) begin
        open_q[w] <= !tail[0];
      end
    end

    assign conserved[w] = total == TotalWidth'(Depth);
    assign head_write[w] = here[0] && head[0];
    assign lemma_ok[w] = (&framed) && (&alone) && (open_before[Stages] == sent_open_i[w])
        && (!port_known_i || ((&port_ok) && port_before[Stages] == sent_port_i[w]))
        && (open_q[w] == buffer_open_i[w]);
  end

`ifdef FORMAL
  for (genvar w = 0; w < Vcs; w++) begin : gen_proof
    CreditConserved_P :
    assert property (@(posedge clk_i) !rst_ni || conserved[w]);
    NoInterleave_P :
    assert property (@(posedge clk_i) !rst_ni || !(head_write[w] && open_q[w]));
  end

  LinkLemmas_P :
  assert property (@(posedge clk_i) !rst_ni || ((&lemma_ok) && (&stage_in_range) && (&stage_la_ok)));
`else
  for (genvar w = 0; w < Vcs; w++) begin : gen_sva
    `HW_ASSERT(CreditConserved_A, conserved[w])
    `HW_ASSERT(NoInterleave_A, head_write[w] |-> !open_q[w])
  end

  `HW_ASSERT(LinkLemmas_A, (&lemma_ok) && (&stage_in_range) && (&stage_la_ok))
`endif

endmodule
