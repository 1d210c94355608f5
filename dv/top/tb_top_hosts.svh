// ============================================================================
// tb_top_hosts.svh  Host model calls through one process each
// ============================================================================

// Under Verilator a task is expanded in place at every call, with every
// task that it calls, so a JTAG access used in many places multiplies the
// code of the build. Each host model is therefore driven from one process.
// The tasks below hand that process a request and wait for its end, which
// costs only delta cycles. A process serves one caller at a time, and a
// second caller waits for its turn.

// ============================================================================
// APB host
// ============================================================================

typedef struct {
  logic        write;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [ 3:0] strb;
  int unsigned delay;
  logic [31:0] rdata;
  logic        error;
} apb_call_t;

apb_call_t   apb_request;
int unsigned apb_calls = 0;
int unsigned apb_returns = 0;

initial begin : apb_process
  forever begin
    wait (apb_calls != apb_returns);
    u_harness.u_apb.transfer(apb_request.write, apb_request.addr, apb_request.wdata, apb_request.strb,
                   apb_request.rdata, apb_request.error, apb_request.delay);
    apb_returns++;
  end
end

// Same arguments as the model's task
task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output logic pslverr, input int unsigned delay = 0);
  int unsigned ticket;
  while (apb_returns != apb_calls) wait (apb_returns == apb_calls);
  apb_request.write = write;
  apb_request.addr  = addr;
  apb_request.wdata = wdata;
  apb_request.strb  = strb;
  apb_request.delay = delay;
  ticket            = ++apb_calls;
  wait (apb_returns >= ticket);
  rdata   = apb_request.rdata;
  pslverr = apb_request.error;
endtask

// ============================================================================
// JTAG host
// ============================================================================

typedef enum int unsigned {
  JTAG_CALL_FABRIC_START,
  JTAG_CALL_FABRIC_WAIT,
  JTAG_CALL_READ_IDCODE,
  JTAG_CALL_IR_SCAN,
  JTAG_CALL_MEASURE_DR,
  JTAG_CALL_RESET_BY_TMS,
  JTAG_CALL_RESET_BY_TRST,
  JTAG_CALL_TRST_RELEASE,
  JTAG_CALL_SET_TCK
} jtag_call_e;

typedef struct {
  jtag_call_e                kind;
  logic                      write;
  logic [              11:0] addr;
  logic [              31:0] wdata;
  int unsigned               cut_at;
  logic [ JtagIrWidth-1:0]   ir;
  longint                    period_ps;
  longint                    start_ps;
  jtag_status_e              status;
  logic [              31:0] rdata;
  int                        length;
  logic [JtagMaxDrWidth-1:0] captured;
} jtag_call_t;

jtag_call_t  jtag_request;
int unsigned jtag_calls = 0;
int unsigned jtag_returns = 0;

initial begin : jtag_process
  logic [JtagIrWidth-1:0] captured_ir;
  forever begin
    wait (jtag_calls != jtag_returns);
    case (jtag_request.kind)
      JTAG_CALL_FABRIC_START:
      u_harness.u_jtag.fabric_start(jtag_request.write, jtag_request.addr, jtag_request.wdata,
                          jtag_request.cut_at);
      JTAG_CALL_FABRIC_WAIT: u_harness.u_jtag.fabric_wait(jtag_request.status, jtag_request.rdata);
      JTAG_CALL_READ_IDCODE: u_harness.u_jtag.read_idcode(jtag_request.rdata);
      JTAG_CALL_IR_SCAN: begin
        u_harness.u_jtag.ir_scan(jtag_request.ir, captured_ir);
        jtag_request.captured = JtagMaxDrWidth'(captured_ir);
      end
      JTAG_CALL_MEASURE_DR:
      u_harness.u_jtag.measure_dr(jtag_request.ir, jtag_request.length, jtag_request.captured);
      JTAG_CALL_RESET_BY_TMS: u_harness.u_jtag.reset_by_tms();
      JTAG_CALL_RESET_BY_TRST: u_harness.u_jtag.reset_by_trst(jtag_request.period_ps);
      JTAG_CALL_TRST_RELEASE: u_harness.u_jtag.trst_release();
      default: u_harness.u_jtag.set_tck(jtag_request.period_ps, jtag_request.start_ps);
    endcase
    jtag_returns++;
  end
end

// Waits until the process is free, so that the request may be written
task automatic jtag_claim();
  while (jtag_returns != jtag_calls) wait (jtag_returns == jtag_calls);
endtask

task automatic jtag_run();
  int unsigned ticket;
  ticket = ++jtag_calls;
  wait (jtag_returns >= ticket);
endtask

// Same arguments as the model's tasks of the same names
task automatic jtag_fabric_start(input logic write, input logic [11:0] addr,
                                 input logic [31:0] wdata,
                                 input int unsigned cut_at = JtagMaxDrWidth + 1);
  jtag_claim();
  jtag_request.kind   = JTAG_CALL_FABRIC_START;
  jtag_request.write  = write;
  jtag_request.addr   = addr;
  jtag_request.wdata  = wdata;
  jtag_request.cut_at = cut_at;
  jtag_run();
endtask

task automatic jtag_fabric_wait(output jtag_status_e status, output logic [31:0] rdata);
  jtag_claim();
  jtag_request.kind = JTAG_CALL_FABRIC_WAIT;
  jtag_run();
  status = jtag_request.status;
  rdata  = jtag_request.rdata;
endtask

task automatic jtag_read_idcode(output logic [31:0] idcode);
  jtag_claim();
  jtag_request.kind = JTAG_CALL_READ_IDCODE;
  jtag_run();
  idcode = jtag_request.rdata;
endtask

task automatic jtag_ir_scan(input logic [JtagIrWidth-1:0] ir,
                            output logic [JtagIrWidth-1:0] captured);
  jtag_claim();
  jtag_request.kind = JTAG_CALL_IR_SCAN;
  jtag_request.ir   = ir;
  jtag_run();
  captured = jtag_request.captured[JtagIrWidth-1:0];
endtask

task automatic jtag_measure_dr(input logic [JtagIrWidth-1:0] ir, output int length,
                               output logic [JtagMaxDrWidth-1:0] captured);
  jtag_claim();
  jtag_request.kind = JTAG_CALL_MEASURE_DR;
  jtag_request.ir   = ir;
  jtag_run();
  length   = jtag_request.length;
  captured = jtag_request.captured;
endtask

task automatic jtag_reset_by_tms();
  jtag_claim();
  jtag_request.kind = JTAG_CALL_RESET_BY_TMS;
  jtag_run();
endtask

task automatic jtag_reset_by_trst(input longint low_ps = 30_000);
  jtag_claim();
  jtag_request.kind      = JTAG_CALL_RESET_BY_TRST;
  jtag_request.period_ps = low_ps;
  jtag_run();
endtask

task automatic jtag_trst_release();
  jtag_claim();
  jtag_request.kind = JTAG_CALL_TRST_RELEASE;
  jtag_run();
endtask

task automatic jtag_set_tck(input longint period_ps, input longint start_ps);
  jtag_claim();
  jtag_request.kind      = JTAG_CALL_SET_TCK;
  jtag_request.period_ps = period_ps;
  jtag_request.start_ps  = start_ps;
  jtag_run();
endtask
