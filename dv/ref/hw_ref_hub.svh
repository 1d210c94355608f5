// ============================================================================
// hw_ref_hub.svh  Hub register file and lock model
// ============================================================================

// ============================================================================
// JTAG TAP constants
// ============================================================================

localparam int unsigned JtagIrWidth = 4;
localparam int unsigned JtagIdcodeWidth = 32;
localparam int unsigned JtagFabricWidth = 44;
localparam int unsigned JtagBypassWidth = 1;
localparam int unsigned JtagMaxDrWidth = 128;

localparam logic [JtagIrWidth-1:0] JtagIrIdcode = 4'b0001;
localparam logic [JtagIrWidth-1:0] JtagIrFabric = 4'b1000;
localparam logic [JtagIrWidth-1:0] JtagIrBypass = 4'b1111;
localparam logic [JtagIrWidth-1:0] JtagIrCapture = 4'b0001;

localparam logic [31:0] JtagIdcode = 32'h1485_0001;

typedef enum logic [2:0] {
  JTAG_OK      = 3'd0,
  JTAG_BUSY    = 3'd1,
  JTAG_DENIED  = 3'd2,
  JTAG_ERROR   = 3'd3,
  JTAG_ABORTED = 3'd4
} jtag_status_e;

// FABRIC data register, shifted in
typedef struct packed {
  logic        start;
  logic        write;
  logic [9:0]  word_address;
  logic [31:0] wdata;
} jtag_fabric_in_t;

// FABRIC data register, captured
typedef struct packed {
  logic [8:0]   zero;
  jtag_status_e status;
  logic [31:0]  rdata;
} jtag_fabric_out_t;

function automatic int unsigned jtag_dr_width(logic [JtagIrWidth-1:0] ir);
  case (ir)
    JtagIrIdcode: return JtagIdcodeWidth;
    JtagIrFabric: return JtagFabricWidth;
    default:      return JtagBypassWidth;
  endcase
endfunction

// ============================================================================
// Access outcomes
// ============================================================================

// HUB_EITHER_ERROR covers a refused write to an unmapped address, where the
// register map leaves the choice between DENIED and ERROR open.
typedef enum int unsigned {
  HUB_DONE,
  HUB_REFUSED,
  HUB_UNMAPPED,
  HUB_EITHER_ERROR,
  HUB_UNKNOWN
} hub_outcome_e;

typedef struct packed {
  hub_outcome_e outcome;
  logic [31:0]  rdata;
  logic [31:0]  rmask;
} hub_result_t;

typedef enum int unsigned {
  HUB_REG_ID,
  HUB_REG_BUILD,
  HUB_REG_LOCK,
  HUB_REG_SCRATCH,
  HUB_REG_IRQ_STATUS,
  HUB_REG_IRQ_ENABLE,
  HUB_REG_INJ_DATA,
  HUB_REG_INJ_COMMIT,
  HUB_REG_INJ_STATUS,
  HUB_REG_OTHER,
  HUB_REG_UNMAPPED,
  HUB_REG_UNKNOWN
} hub_reg_e;

localparam logic [31:0] IrqKnownMask = 32'h0000_0004;

// ============================================================================
// Register file model
// ============================================================================

class hw_ref_hub;

  int unsigned        mesh_x;
  int unsigned        mesh_y;
  int unsigned        srams;
  int unsigned        records;

  host_e              owner;
  logic        [31:0] scratch;
  bit                 scratch_known;
  logic        [ 7:0] irq_status;
  logic        [ 7:0] irq_enable;
  bit                 irq_enable_known;
  logic        [31:0] staging          [3] [InjectWords];
  bit                 pending          [3];
  bit                 inj_error_known  [3];

  function new(int unsigned mesh_x, int unsigned mesh_y, int unsigned srams, int unsigned records);
    this.mesh_x  = mesh_x;
    this.mesh_y  = mesh_y;
    this.srams   = srams;
    this.records = records;
    reset();
  endfunction

  // Fabric reset
  function void reset();
    owner            = HOST_NONE;
    scratch          = '0;
    scratch_known    = 1'b0;
    irq_status       = '0;
    irq_enable       = '0;
    irq_enable_known = 1'b0;
    for (int host = 0; host < 3; host++) begin
      clear_staging(host_e'(host));
      pending[host]         = 1'b0;
      inj_error_known[host] = 1'b1;
    end
  endfunction

  function void clear_staging(host_e host);
    for (int word = 0; word < InjectWords; word++) staging[host][word] = '0;
  endfunction

  function logic [31:0] build_value();
    return {8'h00, 8'(records), 8'(srams), 4'(mesh_y), 4'(mesh_x)};
  endfunction

  function int unsigned clusters();
    return mesh_x * mesh_y;
  endfunction

  function bit in_window(logic [RegAddrWidth-1:0] addr, logic [RegAddrWidth-1:0] base,
                         int unsigned words);
    return int'(addr) >= int'(base) && int'(addr) < int'(base) + 4 * int'(words);
  endfunction

  function int unsigned staging_word(logic [RegAddrWidth-1:0] addr);
    return (int'(addr) - int'(REG_INJ_DATA)) / 4;
  endfunction

  // Address decode
  function hub_reg_e decode(logic [RegAddrWidth-1:0] addr);
    if (addr[1:0] != 2'b00) return HUB_REG_UNKNOWN;
    case (addr)
      REG_ID: return HUB_REG_ID;
      REG_BUILD: return HUB_REG_BUILD;
      REG_LOCK: return HUB_REG_LOCK;
      REG_SCRATCH: return HUB_REG_SCRATCH;
      REG_IRQ_STATUS: return HUB_REG_IRQ_STATUS;
      REG_IRQ_ENABLE: return HUB_REG_IRQ_ENABLE;
      REG_INJ_COMMIT: return HUB_REG_INJ_COMMIT;
      REG_INJ_STATUS: return HUB_REG_INJ_STATUS;
      REG_SCHED_STATUS, REG_PROGRESS_TIMEOUT, REG_POWER_BUDGET, REG_HOST_WEIGHT,
      REG_CQ_STATUS, REG_CQ_FIELDS, REG_CQ_INFO, REG_CQ_DATA, REG_CQ_POP:
      return HUB_REG_OTHER;
      default: ;
    endcase
    if (in_window(addr, REG_INJ_DATA, InjectWords)) return HUB_REG_INJ_DATA;
    if (in_window(addr, REG_CL_STATUS, clusters())) return HUB_REG_OTHER;
    if (in_window(addr, REG_CL_WEIGHT, clusters())) return HUB_REG_OTHER;
    if (in_window(addr, REG_CL_CTRL, clusters())) return HUB_REG_OTHER;

    // PDMA and allocator windows are not modelled here
    if (addr >= REG_PDMA_BASE) return HUB_REG_UNKNOWN;
    return HUB_REG_UNMAPPED;
  endfunction

  // One register access, executed in order
  function hub_result_t access (host_e host, bit write, logic [RegAddrWidth-1:0] addr,
                                logic [31:0] wdata, logic [3:0] strb = 4'hF);
    hub_result_t result;
    hub_reg_e    kind;
    lock_wr_t    lock_wr;

    result = '{outcome: HUB_DONE, rdata: '0, rmask: '0};
    kind   = decode(addr);

    if (kind == HUB_REG_UNKNOWN) begin
      result.outcome = HUB_UNKNOWN;
      return result;
    end

    // Reads
    if (!write) begin
      case (kind)
        HUB_REG_UNMAPPED: result.outcome = HUB_UNMAPPED;
        HUB_REG_ID: begin
          result.rdata = IdValue;
          result.rmask = '1;
        end
        HUB_REG_BUILD: begin
          result.rdata = build_value();
          result.rmask = 32'h00FF_FFFF;
        end
        HUB_REG_LOCK: begin
          result.rdata = 32'(owner);
          result.rmask = 32'h0000_0003;
        end
        HUB_REG_SCRATCH: begin
          result.rdata = scratch;
          result.rmask = scratch_known ? '1 : '0;
        end
        HUB_REG_IRQ_STATUS: begin
          result.rdata = 32'(irq_status);
          result.rmask = IrqKnownMask;
        end
        HUB_REG_IRQ_ENABLE: begin
          result.rdata = 32'(irq_enable);
          result.rmask = irq_enable_known ? 32'h0000_00FF : '0;
        end
        HUB_REG_INJ_DATA: begin
          result.rdata = staging[host][staging_word(addr)];
          result.rmask = '1;
        end
        HUB_REG_INJ_STATUS: begin
          result.rdata = {16'h0000, 8'h00, 6'b0, 1'b0, pending[host]};
          result.rmask = inj_error_known[host] ? 32'h0000_FF03 : 32'h0000_FF01;
        end
        HUB_REG_INJ_COMMIT: result.outcome = HUB_UNKNOWN;
        default: ;
      endcase
      return result;
    end

    // Writes need all four strobes
    if (strb != 4'hF) begin
      result.outcome = HUB_REFUSED;
      return result;
    end

    if (kind == HUB_REG_UNMAPPED) begin
      result.outcome = (owner == host) ? HUB_UNMAPPED : HUB_EITHER_ERROR;
      return result;
    end

    // Lock operations
    if (kind == HUB_REG_LOCK) begin
      lock_wr        = lock_wr_t'(wdata);
      result.outcome = HUB_REFUSED;
      case (lock_wr.op)
        LOCK_OP_CLAIM: begin
          if (owner == HOST_NONE) begin
            owner          = host;
            result.outcome = HUB_DONE;
          end
        end
        LOCK_OP_RELEASE: begin
          if (owner == host) begin
            owner = HOST_NONE;
            clear_staging(host);
            result.outcome = HUB_DONE;
          end
        end
        LOCK_OP_BREAK: begin
          // A break of a free or own lock is left open by the register map
          if (host == HOST_APB && lock_wr.key == LockBreakKey) begin
            if (owner == HOST_JTAG) begin
              owner = HOST_APB;
              clear_staging(HOST_JTAG);
              irq_status[IRQ_LOCK_BROKEN] = 1'b1;
              result.outcome = HUB_DONE;
            end else begin
              result.outcome = HUB_UNKNOWN;
            end
          end
        end
        default: ;
      endcase
      return result;
    end

    // Every other write needs the lock
    if (owner != host) begin
      result.outcome = HUB_REFUSED;
      if (kind == HUB_REG_INJ_COMMIT) inj_error_known[host] = 1'b0;
      return result;
    end

    case (kind)
      HUB_REG_SCRATCH: begin
        scratch       = wdata;
        scratch_known = 1'b1;
      end
      HUB_REG_IRQ_STATUS: irq_status &= ~wdata[7:0] | 8'h01;
      HUB_REG_IRQ_ENABLE: begin
        irq_enable       = wdata[7:0];
        irq_enable_known = 1'b1;
      end
      HUB_REG_INJ_DATA:   staging[host][staging_word(addr)] = wdata;
      default:            result.outcome = HUB_UNKNOWN;
    endcase
    return result;
  endfunction

  // Predicted irq_o, valid when the enable is known and only known bits are enabled
  function bit irq_known();
    return irq_enable_known && ((32'(irq_enable) & ~IrqKnownMask) == 0);
  endfunction

  function bit irq_expected();
    return |(irq_status & irq_enable);
  endfunction

  // Checks of one outcome, returning an empty string on a match
  function string check_apb(hub_result_t result, logic [31:0] rdata, logic pslverr);
    bit expected_error;
    case (result.outcome)
      HUB_UNKNOWN: return "";
      HUB_DONE: expected_error = 1'b0;
      default: expected_error = 1'b1;
    endcase
    if (pslverr !== expected_error)
      return $sformatf("PSLVERR %0b, expected %0b", pslverr, expected_error);
    if (!expected_error && ((rdata ^ result.rdata) & result.rmask) != 0)
      return $sformatf(
          "PRDATA %08h, expected %08h under mask %08h", rdata, result.rdata, result.rmask
      );
    return "";
  endfunction

  function string check_jtag(hub_result_t result, logic [31:0] rdata, jtag_status_e status);
    case (result.outcome)
      HUB_UNKNOWN: return "";
      HUB_DONE: if (status != JTAG_OK) return $sformatf("status %s, expected OK", status.name());
      HUB_REFUSED:
      if (status != JTAG_DENIED) return $sformatf("status %s, expected DENIED", status.name());
      HUB_UNMAPPED:
      if (status != JTAG_ERROR) return $sformatf("status %s, expected ERROR", status.name());
      HUB_EITHER_ERROR:
      if (status != JTAG_ERROR && status != JTAG_DENIED)
        return $sformatf("status %s, expected DENIED or ERROR", status.name());
      default: ;
    endcase
    if (result.outcome == HUB_DONE && ((rdata ^ result.rdata) & result.rmask) != 0)
      return $sformatf(
          "rdata %08h, expected %08h under mask %08h", rdata, result.rdata, result.rmask
      );
    return "";
  endfunction

endclass
