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

  assign port_o = xy_route(dst_i, x_i, y_i);

  // Hub endpoints at (0,0) only
  logic hub_endpoint;

  assign hub_endpoint = (dst_i.port == EP_CTRL) || (dst_i.port == EP_ALLOC);

  `HW_ASSERT(RouteHubEndpoint_A,
             valid_i && hub_endpoint && dst_i.x == x_i && dst_i.y == y_i |-> x_i == '0 && y_i == '0)

endmodule
