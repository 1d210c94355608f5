// ============================================================================
// hw_rtr_route.sv  XY route computation for one head flit
// ============================================================================

module hw_rtr_route (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic              [hw_pkg::CoordWidth-1:0] x_i,
    input  logic              [hw_pkg::CoordWidth-1:0] y_i,
    input  logic                                       valid_i,
    input  hw_pkg::endpoint_t                          dst_i,
    output hw_pkg::port_e                              port_o
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  // X first, then Y, then the endpoint at this router
  always_comb begin
    if (dst_i.x > x_i) begin
      port_o = PORT_EAST;
    end else if (dst_i.x < x_i) begin
      port_o = PORT_WEST;
    end else if (dst_i.y > y_i) begin
      port_o = PORT_NORTH;
    end else if (dst_i.y < y_i) begin
      port_o = PORT_SOUTH;
    end else begin
      unique case (dst_i.port)
        EP_CTRL:  port_o = PORT_WEST;
        EP_ALLOC: port_o = PORT_SOUTH;
        default:  port_o = PORT_LOCAL;
      endcase
    end
  end

  // Controller and allocator endpoints exist at router (0,0) only
  logic hub_endpoint;

  assign hub_endpoint = (dst_i.port == EP_CTRL) || (dst_i.port == EP_ALLOC);

  `HW_ASSERT(RouteHubEndpoint_A,
             valid_i && hub_endpoint && dst_i.x == x_i && dst_i.y == y_i |-> x_i == '0 && y_i == '0)

endmodule
