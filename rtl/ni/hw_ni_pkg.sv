// ============================================================================
// hw_ni_pkg.sv  Network interface internal types and sizes
// ============================================================================

package hw_ni_pkg;

  import hw_pkg::*;

  // ==========================================================================
  // Queue depths in flits
  // ==========================================================================

  // A depth of zero means the virtual network is not used in that mode.
  function automatic int unsigned rx_queue_depth(bit hub_mode, vnet_e vnet);
    if (hub_mode) begin
      return 2;
    end
    unique case (vnet)
      VNET_CTRL: return CtrlQueuePackets * MaxCtrlFlits;
      VNET_SCAN: return ScanQueuePackets * MaxPacketFlits;
      VNET_RSP:  return 2;
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned tx_queue_depth(bit hub_mode, vnet_e vnet);
    unique case (vnet)
      VNET_CTRL: return 2 * MaxCtrlFlits;
      VNET_SCAN: return 0;
      VNET_REQ:  return 2;
      default:   return hub_mode ? 4 : 0;
    endcase
  endfunction

  // ==========================================================================
  // Register unit
  // ==========================================================================

  localparam int unsigned AnswerDepth = 4;
  localparam int unsigned UnknownWidth = 16;
  localparam int unsigned UnitAddrLsb = 8;

  typedef enum logic [1:0] {
    REGS_OP_READ   = 2'd0,
    REGS_OP_WRITE  = 2'd1,
    // Completion without register access
    REGS_OP_REJECT = 2'd2
  } regs_op_e;

  typedef struct packed {
    regs_op_e                op;
    logic [TagWidth-1:0]     tag;
    logic [RegAddrWidth-1:0] addr;
    logic [31:0]             wdata;
    unit_e                   unit;
    status_e                 status;
  } regs_cmd_t;

  // Single-flit NI answer
  typedef struct packed {
    msg_type_e              mtype;
    logic [TagWidth-1:0]    tag;
    logic [FieldsWidth-1:0] fields;
  } answer_t;

endpackage
