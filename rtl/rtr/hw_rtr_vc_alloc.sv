// ============================================================================
// hw_rtr_vc_alloc.sv  Separable VC allocator, output stage
// ============================================================================

module hw_rtr_vc_alloc #(
    parameter  int unsigned Vnets = hw_pkg::NumVnets,
    localparam int unsigned Vcs   = Vnets * hw_pkg::VcsPerVnet
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Requests of every input VC, with the downstream VC each has chosen
    input  logic          [hw_pkg::NumPorts-1:0][Vcs-1:0] req_i,
    input  hw_pkg::port_e [hw_pkg::NumPorts-1:0][Vcs-1:0] port_i,
    input  logic          [hw_pkg::NumPorts-1:0][Vcs-1:0] vc_i,
    output logic          [hw_pkg::NumPorts-1:0][Vcs-1:0] grant_o,
    // Downstream VCs given this cycle, indexed by output
    output logic          [hw_pkg::NumPorts-1:0][Vcs-1:0] alloc_o
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  // The order rule leaves at most one requester per input, virtual network
  // and output, so each downstream VC arbitrates over input ports only.
  logic [NumPorts-1:0][Vcs-1:0][NumPorts-1:0] out_req;
  logic [NumPorts-1:0][Vcs-1:0][NumPorts-1:0] out_grant;

  always_comb begin
    out_req = '0;
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned w = 0; w < Vcs; w++) begin
        for (int unsigned i = 0; i < NumPorts; i++) begin
          for (int unsigned k = 0; k < VcsPerVnet; k++) begin
            int unsigned v;
            v = w / VcsPerVnet * VcsPerVnet + k;
            if (req_i[i][v] && port_i[i][v] == port_e'(o) && vc_i[i][v] == 1'(w % VcsPerVnet)) begin
              out_req[o][w][i] = 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : gen_out
    for (genvar w = 0; w < Vcs; w++) begin : gen_vc
      logic [$clog2(NumPorts)-1:0] unused_index;

      hw_rr_arb #(
          .Num(NumPorts)
      ) u_vc_arb (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .req_i    (out_req[o][w]),
          .advance_i(1'b1),
          .grant_o  (out_grant[o][w]),
          .index_o  (unused_index),
          .valid_o  (alloc_o[o][w])
      );
    end
  end

  // Back to the requesting input VC, over grants padded to every port code
  localparam int unsigned PortSlots = 2 ** $bits(port_e);

  logic [PortSlots-1:0][Vcs-1:0][NumPorts-1:0] grant_slots;

  assign grant_slots = (PortSlots * Vcs * NumPorts)'(out_grant);

  always_comb begin
    grant_o = '0;
    for (int unsigned i = 0; i < NumPorts; i++) begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        int unsigned w;
        w = v / VcsPerVnet * VcsPerVnet + int'(vc_i[i][v]);
        grant_o[i][v] = req_i[i][v] && grant_slots[port_i[i][v]][w][i];
      end
    end
  end

  // Two heads of one input and virtual network never ask for one output
  for (genvar i = 0; i < NumPorts; i++) begin : gen_check
    for (genvar n = 0; n < Vnets; n++) begin : gen_vnet
      `HW_ASSERT(VaOrderOneRequester_A,
                 !(req_i[i][2*n] && req_i[i][2*n+1] && port_i[i][2*n] == port_i[i][2*n+1]))
    end
  end

endmodule
