// ============================================================================
// hw_access_cover.sv  Host access cover points on the register arbiter
// ============================================================================

module hw_access_cover
  import hw_pkg::*;
  import hw_reg_pkg::*;
#(
    parameter int unsigned DataWidth    = 32,
    parameter int unsigned HostReqWidth = 1 + RegAddrWidth + DataWidth
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     apb_valid_i,
    input logic  [HostReqWidth-1:0] apb_req_i,
    input logic                     jtag_valid_i,
    input logic  [HostReqWidth-1:0] jtag_req_i,
    input host_e                    lock_owner_o
);

  // Host request of the arbiter, laid out as in the access unit's package,
  // which the unit testbenches do not compile
  typedef struct packed {
    logic                    write;
    logic [RegAddrWidth-1:0] addr;
    logic [DataWidth-1:0]    wdata;
  } host_req_t;

  function automatic logic is_lock_op(logic valid, host_req_t req, lock_op_e op);
    lock_wr_t lock_wr;
    lock_wr = lock_wr_t'(req.wdata);
    return valid && req.write && (req.addr == REG_LOCK) && (lock_wr.op == op);
  endfunction

  host_req_t apb_req;
  host_req_t jtag_req;

  assign apb_req  = host_req_t'(apb_req_i);
  assign jtag_req = host_req_t'(jtag_req_i);

  // Both hosts claim the free lock in one cycle
  AccessClaimTogether_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) is_lock_op(
      apb_valid_i, apb_req, LOCK_OP_CLAIM
  ) && is_lock_op(
      jtag_valid_i, jtag_req, LOCK_OP_CLAIM
  ) && (lock_owner_o == HOST_NONE));

  // APB breaks a JTAG lock
  AccessBreakJtagLock_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) is_lock_op(
      apb_valid_i, apb_req, LOCK_OP_BREAK
  ) && (lock_owner_o == HOST_JTAG));

  // A write by the host without the lock
  AccessWriteWithoutLock_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jtag_valid_i && !apb_valid_i && jtag_req.write && (jtag_req.addr != REG_LOCK) &&
      (lock_owner_o == HOST_APB));

endmodule

bind hw_access_regs hw_access_cover u_access_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_valid_i (apb_valid_i),
    .apb_req_i   (apb_req_i),
    .jtag_valid_i(jtag_valid_i),
    .jtag_req_i  (jtag_req_i),
    .lock_owner_o(lock_owner_o)
);
