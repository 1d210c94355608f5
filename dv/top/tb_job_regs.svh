// ============================================================================
// tb_job_regs.svh  Register table from both hosts, interrupt sources
// ============================================================================

// ============================================================================
// Register table
// ============================================================================

// Access kinds of a table row. A row with side effects on write (commit,
// pop, clear, fence, lock, W1C) is only read and written by the host
// without the lock, which must change nothing.
typedef enum int unsigned {
  TABLE_RW,
  TABLE_RO,
  TABLE_WO,
  TABLE_SIDE,
  TABLE_UNMAPPED
} table_access_e;

// One register. reset_mask holds the bits with a fixed reset value and
// defined the bits of its fields, and every other bit must read zero. value_a
// and value_b are two legal values that the owner writes, compared on
// read-back under defined.
typedef struct {
  logic [11:0]   addr;
  string         name;
  table_access_e access;
  logic [31:0]   reset;
  logic [31:0]   reset_mask;
  logic [31:0]   defined;
  logic [31:0]   value_a;
  logic [31:0]   value_b;
  bit            per_host;
  bit            both_hosts;
  bit            reads_zero;
} table_row_t;

function automatic void add_row(ref table_row_t rows[$], input logic [11:0] addr,
                                input string name, input table_access_e access,
                                input logic [31:0] reset, input logic [31:0] reset_mask,
                                input logic [31:0] defined, input logic [31:0] value_a = '0,
                                input logic [31:0] value_b = '0, input bit both_hosts = 1'b1);
  table_row_t row;
  row.addr       = addr;
  row.name       = name;
  row.access     = access;
  row.reset      = reset;
  row.reset_mask = reset_mask;
  row.defined    = defined;
  row.value_a    = value_a;
  row.value_b    = value_b;
  row.per_host   = 1'b0;
  row.both_hosts = both_hosts;
  row.reads_zero = 1'b0;
  rows.push_back(row);
endfunction

// Hub registers after the boot read of a blank fuse store. Arrays are run
// whole from APB, and their first entries from JTAG too.
function automatic void hub_table(ref table_row_t rows[$]);
  logic [31:0] build;
  bit          edge_entry;
  build = {8'h00, 8'(FuseRecords), 8'(Srams), 4'(MeshY), 4'(MeshX)};

  // Access unit. LOCK is checked around the passes.
  add_row(rows, REG_ID, "ID", TABLE_RO, IdValue, '1, '1);
  add_row(rows, REG_BUILD, "BUILD", TABLE_RO, build, '1, 32'h00FF_FFFF);
  add_row(rows, REG_SCRATCH, "SCRATCH", TABLE_RW, '0, '0, '1, 32'hA5C3_0F96, 32'h5A3C_F069);
  add_row(rows, REG_IRQ_STATUS, "IRQ_STATUS", TABLE_SIDE, '0, 32'h0000_00FF, 32'h0000_00FF);
  add_row(rows, REG_IRQ_ENABLE, "IRQ_ENABLE", TABLE_RW, '0, '0, 32'h0000_00FF, 32'h0000_00FF,
          32'h0000_0055);

  // Scheduler
  add_row(rows, REG_SCHED_STATUS, "SCHED_STATUS", TABLE_RO, '0, 32'h00FF_FF3F, 32'h00FF_FF3F);
  add_row(rows, REG_PROGRESS_TIMEOUT, "PROGRESS_TIMEOUT", TABLE_RW, 32'd1024, 32'h0000_FFFF,
          32'h0000_FFFF, 32'h0000_FBFF, 32'h0000_0400);
  add_row(rows, REG_POWER_BUDGET, "POWER_BUDGET", TABLE_RW, 32'd4095, 32'h0000_0FFF,
          32'h0000_0FFF, 32'h0000_0AAA, 32'h0000_0555);
  add_row(rows, REG_HOST_WEIGHT, "HOST_WEIGHT", TABLE_RW, 32'd1, 32'h0000_000F, 32'h0000_000F,
          32'h0000_000A, 32'h0000_0005);
  add_row(rows, REG_JOB_TIMEOUT, "JOB_TIMEOUT", TABLE_RW, '0, '1, '1, 32'hAAAA_5555,
          32'h5555_AAAA);
  add_row(rows, REG_JOB_STATUS, "JOB_STATUS", TABLE_RO, '0, 32'h1F1F_1FFF, 32'h1F1F_1FFF);
  add_row(rows, REG_FENCE_STATUS, "FENCE_STATUS", TABLE_RO, '0, '1, '1);
  for (int i = 0; i < int'(InjectWords); i++) begin
    edge_entry = (i == 0);
    add_row(rows, REG_INJ_DATA + 12'(4 * i), $sformatf("INJ_DATA[%0d]", i), TABLE_RW, '0, '1,
            '1, 32'hC33C_A55A ^ 32'(i), 32'h3CC3_5AA5 ^ 32'(i << 8), edge_entry);
    rows[rows.size()-1].per_host = 1'b1;
  end
  add_row(rows, REG_INJ_COMMIT, "INJ_COMMIT", TABLE_WO, '0, '0, '0, {25'h0, VNET_CTRL, 1'b0, 4'd1});
  add_row(rows, REG_INJ_STATUS, "INJ_STATUS", TABLE_RO, '0, 32'h0000_FF03, 32'h0000_FF03);
  rows[rows.size()-1].per_host = 1'b1;
  add_row(rows, REG_CQ_STATUS, "CQ_STATUS", TABLE_RO, '0, 32'h0000_003F, 32'h0000_003F);
  add_row(rows, REG_CQ_FIELDS, "CQ_FIELDS", TABLE_RO, '0, '0, '1);
  add_row(rows, REG_CQ_INFO, "CQ_INFO", TABLE_RO, '0, '0, 32'h0F00_FF1F);
  add_row(rows, REG_CQ_DATA, "CQ_DATA", TABLE_RO, '0, '0, '1);
  add_row(rows, REG_CQ_POP, "CQ_POP", TABLE_WO, '0, '0, '0, 32'h1);
  for (int c = 0; c < Clusters; c++) begin
    edge_entry = (c == 0);
    add_row(rows, REG_CL_STATUS + 12'(4 * c), $sformatf("CL_STATUS[%0d]", c), TABLE_RO,
            32'h0000_1091, 32'h0000_1FFF, 32'h0000_1FFF, '0, '0, edge_entry);
    add_row(rows, REG_CL_WEIGHT + 12'(4 * c), $sformatf("CL_WEIGHT[%0d]", c), TABLE_RW, 32'd1,
            32'h0000_000F, 32'h0000_000F, 32'h0000_000A, 32'h0000_0005, edge_entry);
    add_row(rows, REG_CL_CTRL + 12'(4 * c), $sformatf("CL_CTRL[%0d]", c), TABLE_SIDE, '0,
            32'h0000_3FF7, 32'h0000_3FF7, 32'h0000_0002, '0, edge_entry);
  end

  // Pattern DMA. The log ring reads full while its size is below 2, which
  // it is at reset.
  add_row(rows, REG_PDMA_STATUS, "PDMA_STATUS", TABLE_RO, 32'h0100_0000, 32'h013F_1F1F,
          32'h013F_1F1F);
  add_row(rows, REG_PDMA_CTRL, "PDMA_CTRL", TABLE_WO, '0, '0, '0, 32'h1);
  add_row(rows, REG_PDMA_COUNTS, "PDMA_COUNTS", TABLE_RO, '0, 32'h00FF_FFFF, 32'h00FF_FFFF);
  add_row(rows, REG_PDMA_JOBS, "PDMA_JOBS", TABLE_RO, '0, 32'h0000_FFFF, 32'h0000_FFFF);
  add_row(rows, REG_LOG_BASE, "LOG_BASE", TABLE_RW, '0, 32'hFFFF_FFF0, 32'hFFFF_FFF0,
          32'hA5A5_A5AF, 32'h5A5A_5A50);
  add_row(rows, REG_LOG_SIZE, "LOG_SIZE", TABLE_RW, '0, 32'h0000_FFFF, 32'h0000_FFFF,
          32'h0000_AAAA, 32'h0000_5555);
  add_row(rows, REG_LOG_HEAD, "LOG_HEAD", TABLE_SIDE, '0, 32'h0000_FFFF, 32'h0000_FFFF, 32'h1);
  add_row(rows, REG_LOG_TAIL, "LOG_TAIL", TABLE_RO, '0, 32'h0000_FFFF, 32'h0000_FFFF);
  add_row(rows, REG_LOG_DROPPED, "LOG_DROPPED", TABLE_RO, '0, 32'h0000_FFFF, 32'h0000_FFFF);
  for (int c = 0; c < Clusters; c++) begin
    logic [11:0] regs;
    regs       = 12'(RingRegStride * c);
    edge_entry = (c == 0);
    add_row(rows, REG_RING_BASE + regs, $sformatf("RING_BASE[%0d]", c), TABLE_RW, '0,
            32'hFFFF_FFE0, 32'hFFFF_FFE0, 32'hAAAA_AABF, 32'h5555_5540, edge_entry);
    add_row(rows, REG_RING_SIZE + regs, $sformatf("RING_SIZE[%0d]", c), TABLE_RW, 32'd2,
            32'h0000_01FF, 32'h0000_01FF, 32'h0000_0100, 32'h0000_00FF, edge_entry);
    add_row(rows, REG_RING_TAIL + regs, $sformatf("RING_TAIL[%0d]", c), TABLE_RW, '0,
            32'h0000_00FF, 32'h0000_00FF, 32'h0000_0001, 32'h0000_0000, edge_entry);
    add_row(rows, REG_RING_CTRL + regs, $sformatf("RING_CTRL[%0d]", c), TABLE_SIDE, '0,
            32'h01FF_FFFF, 32'h01FF_FFFF, 32'h0000_0001, '0, edge_entry);
  end

  // Allocator, boot ended with every record blank
  add_row(rows, REG_ALLOC_STATUS, "ALLOC_STATUS", TABLE_RO, 32'h1, 32'h0000_01FF, 32'h0000_01FF);
  add_row(rows, REG_ALLOC_CTRL, "ALLOC_CTRL", TABLE_WO, '0, '0, '0, 32'h2);
  add_row(rows, REG_ALLOC_COUNTS, "ALLOC_COUNTS", TABLE_RO, 32'(FuseRecords), '1, '1);
  add_row(rows, REG_ALLOC_FUSE, "ALLOC_FUSE", TABLE_RO, '0, 32'h00FF_FFFF, 32'h00FF_FFFF);
  add_row(rows, REG_ALLOC_FUSE_CTRL, "ALLOC_FUSE_CTRL", TABLE_RW, '0, 32'h0000_0071,
          32'h0000_0071, 32'h0000_0071, 32'h0000_0020);
  add_row(rows, REG_ALLOC_FUSE_COMMIT, "ALLOC_FUSE_COMMIT", TABLE_WO, '0, '1, '0, 32'h1);
  rows[rows.size()-1].reads_zero = 1'b1;
  add_row(rows, REG_ALLOC_FUSE_TIMING, "ALLOC_FUSE_TIMING", TABLE_RW, 32'h000F_3F3F,
          32'h000F_3F3F, 32'h000F_3F3F, 32'h000F_3F3F, 32'h0002_0101);
  add_row(rows, REG_ALLOC_FUSE_RESULT, "ALLOC_FUSE_RESULT", TABLE_RO, '0, 32'h00FF_FFFF,
          32'h00FF_FFFF);
  for (int c = 0; c < Clusters; c++) begin
    edge_entry = (c == 0);
    add_row(rows, REG_ALLOC_SETTING + 12'(4 * c), $sformatf("ALLOC_SETTING[%0d]", c), TABLE_RW,
            '0, 32'h0000_1F1F, 32'h0000_1F1F, 32'h0000_1F1F, 32'h0000_0A15, edge_entry);
    add_row(rows, REG_ALLOC_ACTIVE + 12'(4 * c), $sformatf("ALLOC_ACTIVE[%0d]", c), TABLE_RO,
            '0, 32'h001F_1F1F, 32'h001F_1F1F, '0, '0, edge_entry);
  end
  for (int r = 0; r < int'(FuseRecords); r++) begin
    edge_entry = (r == 0);
    add_row(rows, REG_ALLOC_SHADOW + 12'(4 * r), $sformatf("ALLOC_SHADOW[%0d]", r), TABLE_RO,
            '0, '1, '1, '0, '0, edge_entry);
  end
  for (int k = 0; k < int'(FuseRecords) / 16; k++) begin
    edge_entry = (k == 0);
    add_row(rows, REG_ALLOC_STATE + 12'(4 * k), $sformatf("ALLOC_STATE[%0d]", k), TABLE_RO, '0,
            '1, '1, '0, '0, edge_entry);
  end

  // Entries past the build's clusters and records, where no other register
  // lies
  if (Clusters < int'(MaxClusters)) begin
    add_row(rows, REG_CL_STATUS + 12'(4 * Clusters), "CL_STATUS past the clusters",
            TABLE_UNMAPPED, '0, '0, '0, 32'h1);
    add_row(rows, REG_RING_TAIL + 12'(RingRegStride * Clusters), "RING_TAIL past the clusters",
            TABLE_UNMAPPED, '0, '0, '0, 32'h1);
    add_row(rows, REG_ALLOC_SETTING + 12'(4 * Clusters), "ALLOC_SETTING past the clusters",
            TABLE_UNMAPPED, '0, '0, '0, 32'h1);
  end
  if (FuseRecords < MaxRecords) begin
    add_row(rows, REG_ALLOC_SHADOW + 12'(4 * FuseRecords), "ALLOC_SHADOW past the records",
            TABLE_UNMAPPED, '0, '0, '0, 32'h1);
    add_row(rows, REG_ALLOC_STATE + 12'(4 * (FuseRecords / 16)), "ALLOC_STATE past the records",
            TABLE_UNMAPPED, '0, '0, '0, 32'h1);
  end
endfunction

// ============================================================================
// Running the table
// ============================================================================

function automatic host_e other_host(host_e host);
  return (host == HOST_APB) ? HOST_JTAG : HOST_APB;
endfunction

// Reset or restored value and reserved bits, read by one host
task automatic table_expect(input table_row_t row, input host_e host, input string when);
  logic [31:0] value;
  if (row.access == TABLE_UNMAPPED) begin
    reg_read_unmapped(row.addr, row.name, host);
    return;
  end
  reg_read(row.addr, value, row.name, host);
  if (row.access == TABLE_WO && !row.reads_zero) return;
  check((value & row.reset_mask) == (row.reset & row.reset_mask) && (value & ~row.defined) == '0,
        $sformatf("%s %s read by %s: %08h, want %08h under %08h and zero outside %08h",
                  row.name, when, host_name(host), value, row.reset, row.reset_mask,
                  row.defined));
endtask

// A value written by the owner and read back
task automatic table_write_back(input table_row_t row, input host_e owner, input host_e reader,
                                input logic [31:0] wdata);
  logic [31:0] value;
  reg_write(row.addr, wdata, row.name, owner);
  reg_read(row.addr, value, row.name, reader);
  check((value & row.defined) == (wdata & row.defined) && (value & ~row.defined) == '0,
        $sformatf("%s written %08h by %s reads %08h from %s, want %08h", row.name, wdata,
                  host_name(owner), value, host_name(reader), wdata & row.defined));
endtask

// The host without the lock is refused and changes nothing
task automatic table_refused(input table_row_t row, input host_e writer);
  if (row.access == TABLE_UNMAPPED) begin
    reg_write_refused(row.addr, row.value_a, row.name, writer);
  end else begin
    reg_write_no_lock(row.addr, (row.access == TABLE_RW) ? row.value_a : '1, row.name, writer);
  end
  table_expect(row, HOST_APB, "after a write without the lock");
endtask

// APB reads every row and checks its every step. JTAG, whose accesses take
// about 700 fabric cycles each, reads the rows of both hosts at reset, is
// refused without the lock, and as the owner writes one value and the reset
// value back. A staged word is read back by the host that staged it.
task automatic table_row(input table_row_t row, input host_e owner);
  host_e       reader;
  logic [31:0] junk;
  reader = (row.per_host && owner == HOST_JTAG) ? HOST_JTAG : HOST_APB;

  table_expect(row, HOST_APB, "at reset");
  if (row.both_hosts && owner == HOST_APB) table_expect(row, HOST_JTAG, "at reset");
  if (row.both_hosts || owner == HOST_JTAG) table_refused(row, other_host(owner));
  if (owner == HOST_APB) begin
    case (row.access)
      TABLE_RW: begin
        table_write_back(row, owner, reader, row.value_a);
        table_write_back(row, owner, reader, row.value_b);
        table_write_back(row, owner, reader, row.reset);
      end
      TABLE_RO: begin
        checked_access(EXPECT_ANY, owner, 1'b1, row.addr, ~row.reset, junk, row.name);
        table_expect(row, HOST_APB, "after a write by the owner");
      end
      TABLE_UNMAPPED: reg_write_refused(row.addr, row.value_a, row.name, owner);
      default: ;
    endcase
  end else if (row.both_hosts && row.access == TABLE_RW) begin
    table_write_back(row, owner, reader, row.value_a);
    table_write_back(row, owner, reader, row.reset);
  end
endtask

// Polls the allocator until its boot has ended
task automatic wait_alloc_boot(input longint unsigned limit = 40_000);
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(REG_ALLOC_STATUS, value, "ALLOC_STATUS");
    if (value[0] || cycle - start > limit) break;
    repeat (200) @(posedge clk);
  end
  check(value[0], $sformatf("ALLOC_STATUS %08h: boot not ended after %0d cycles", value, limit));
endtask

task automatic expect_lock(input host_e owner_code, input string when);
  reg_expect(REG_LOCK, 32'(owner_code), '1, $sformatf("LOCK %s", when), HOST_APB);
  reg_expect(REG_LOCK, 32'(owner_code), '1, $sformatf("LOCK %s", when), HOST_JTAG);
endtask

// Every hub register from both hosts, APB owning the lock first and JTAG
// second. Each pass starts from the reset values, which the first pass
// restores. +APB_ONLY leaves JTAG out, for the large build, whose JTAG
// accesses are those of the small build and cost most of its run time.
task automatic test_reg_table();
  table_row_t rows[$];
  host_e      owners[$];

  hub_table(rows);
  note($sformatf("register table of %0d rows", rows.size()));
  wait_alloc_boot();
  for (int c = 0; c < Clusters; c++) wait_chain_loaded(c);

  expect_lock(HOST_NONE, "at reset");
  owners = '{HOST_APB, HOST_JTAG};
  if ($test$plusargs("APB_ONLY")) begin
    owners = '{HOST_APB};
    foreach (rows[i]) rows[i].both_hosts = 1'b0;
  end
  foreach (owners[pass]) begin
    reg_write(REG_LOCK, lock_word(LOCK_OP_CLAIM), "LOCK claim", owners[pass]);
    expect_lock(owners[pass], "claimed");
    foreach (rows[i]) table_row(rows[i], owners[pass]);
    reg_write(REG_LOCK, lock_word(LOCK_OP_RELEASE), "LOCK release", owners[pass]);
    expect_lock(HOST_NONE, "released");
  end
  check(u_harness.u_mem.reads_issued == 0,
        $sformatf("%0d memory reads during the register test", u_harness.u_mem.reads_issued));
endtask

// ============================================================================
// Cluster registers through REG_RD and REG_WR
// ============================================================================

typedef enum int unsigned {
  CLUSTER_READ,
  CLUSTER_WRITE
} cluster_access_e;

// One command staged and committed by the owner
task automatic commit_command(input host_e owner, input int unsigned cluster,
                              input cluster_access_e kind, input logic [11:0] addr,
                              input logic [31:0] wdata);
  head_t           head;
  reg_cmd_fields_t fields;
  host_tag      = (host_tag == 8'hFF) ? 8'hC0 : host_tag + 1;
  fields        = '0;
  fields.addr   = addr;
  head          = '0;
  head.dst.x    = CoordWidth'(cluster % MeshX);
  head.dst.y    = CoordWidth'(cluster / MeshX);
  head.dst.port = EP_CLUSTER;
  head.src.port = EP_CTRL;
  head.mtype    = (kind == CLUSTER_WRITE) ? MSG_REG_WR : MSG_REG_RD;
  head.len      = LengthWidth'((kind == CLUSTER_WRITE) ? 2 : 1);
  head.tag      = host_tag;
  head.fields   = fields;
  reg_write(REG_INJ_DATA, head[31:0], "INJ_DATA[0]", owner);
  reg_write(REG_INJ_DATA + 12'h4, head[63:32], "INJ_DATA[1]", owner);
  if (kind == CLUSTER_WRITE) begin
    reg_write(REG_INJ_DATA + 12'h8, wdata, "INJ_DATA[2]", owner);
    reg_write(REG_INJ_DATA + 12'hC, '0, "INJ_DATA[3]", owner);
  end
  reg_write(REG_INJ_COMMIT, {25'h0, VNET_CTRL, 1'b0, 4'(head.len)}, "INJ_COMMIT", owner);
endtask

// A command and its answer from the completion queue, read data or COMPL
// status
task automatic cluster_command(input host_e owner, input int unsigned cluster,
                               input cluster_access_e kind, input logic [11:0] addr,
                               input logic [31:0] wdata, output logic [31:0] rdata,
                               output status_e status);
  logic [31:0]     value;
  logic [31:0]     info;
  logic [31:0]     answer;
  cq_info_t        entry;
  compl_fields_t   compl;
  longint unsigned start;
  bit              found;
  commit_command(owner, cluster, kind, addr, wdata);

  // The answer, past any cache report queued ahead of it
  rdata  = '0;
  status = STATUS_BUSY;
  start  = cycle;
  found  = 1'b0;
  while (!found && cycle - start < 20_000) begin
    reg_read(REG_CQ_STATUS, value, "CQ_STATUS");
    if (value[5:0] == 0) begin
      repeat (10) @(posedge clk);
      continue;
    end
    reg_read(REG_CQ_INFO, info, "CQ_INFO");
    reg_read(REG_CQ_FIELDS, answer, "CQ_FIELDS");
    reg_write(REG_CQ_POP, 32'h1, "CQ_POP", owner);
    entry = cq_info_t'(info);
    if (entry.mtype == MSG_LRC_REPORT) continue;
    check(entry.tag == host_tag && entry.cluster == 4'(cluster) &&
          (entry.mtype == MSG_RD_DATA || entry.mtype == MSG_COMPL),
          $sformatf("cluster %0d register %03h answered CQ_INFO %08h, want tag %02h", cluster,
                    addr, info, host_tag));
    if (entry.mtype == MSG_RD_DATA) begin
      rdata  = answer;
      status = STATUS_OK;
    end else begin
      compl  = compl_fields_t'(answer);
      status = compl.status;
    end
    found = 1'b1;
  end
  check(found, $sformatf("cluster %0d register %03h: no answer", cluster, addr));
endtask

// Cluster registers after the boot of an empty cache, with the cluster idle
function automatic void cluster_table(ref table_row_t rows[$], input int unsigned cluster);
  logic [31:0] id;
  id = {20'h0, 4'(cluster / MeshX), 4'(cluster % MeshX), 4'(cluster)};

  add_row(rows, 12'h000 | CREG_NI_ID, "NI_ID", TABLE_RO, id, 32'h0000_0FFF, 32'h0000_0FFF);
  add_row(rows, 12'h000 | CREG_NI_STATUS, "NI_STATUS", TABLE_RO, 32'h1, 32'h7, 32'h7);
  add_row(rows, 12'h000 | CREG_NI_UNKNOWN, "NI_UNKNOWN", TABLE_RO, '0, '1, '1);
  add_row(rows, 12'h000 | CREG_NI_SCRATCH, "NI_SCRATCH", TABLE_RW, '0, '0, '1, 32'h96A5_C30F,
          32'h695A_3CF0);
  add_row(rows, 12'h100 | CREG_SCAN_STATUS, "SCAN_STATUS", TABLE_RO, '0, 32'h3, 32'h3);
  add_row(rows, 12'h100 | CREG_SCAN_PATTERNS, "SCAN_PATTERNS", TABLE_RO, '0, '0, '1);
  add_row(rows, 12'h100 | CREG_SCAN_FAILS, "SCAN_FAILS", TABLE_RO, '0, '0, '1);
  for (int i = 0; i < 8; i++) begin
    add_row(rows, 12'h100 | (CREG_SCAN_LOG + 8'(8 * i)), $sformatf("SCAN_LOG[%0d] word 0", i),
            TABLE_RO, '0, '0, 32'h7FFF_FFFF, '0, '0, 1'b0);
    add_row(rows, 12'h100 | (CREG_SCAN_LOG + 8'(8 * i + 4)), $sformatf("SCAN_LOG[%0d] word 1", i),
            TABLE_RO, '0, '0, 32'h0000_0FFF, '0, '0, 1'b0);
  end
  add_row(rows, 12'h200 | CREG_MBIST_STATUS, "MBIST_STATUS", TABLE_RO, '0, 32'h1, 32'hF);
  add_row(rows, 12'h200 | CREG_MBIST_FAILS, "MBIST_FAILS", TABLE_RO, '0, '0, '1);
  for (int i = 0; i < 16; i++) begin
    add_row(rows, 12'h200 | (CREG_MBIST_PROGRAM + 8'(4 * i)), $sformatf("MBIST_PROGRAM[%0d]", i),
            TABLE_RW, '0, '0, 32'h0000_FFFF, 32'h0000_FFFC ^ 32'(i << 4),
            32'h0000_0A50 ^ 32'(i << 4), 1'b0);
  end
  for (int i = 0; i < 8; i++) begin
    add_row(rows, 12'h200 | (CREG_MBIST_LOG + 8'(8 * i)), $sformatf("MBIST_LOG[%0d] word 0", i),
            TABLE_RO, '0, '0, '1, '0, '0, 1'b0);
    add_row(rows, 12'h200 | (CREG_MBIST_LOG + 8'(8 * i + 4)),
            $sformatf("MBIST_LOG[%0d] word 1", i), TABLE_RO, '0, '0, '1, '0, '0, 1'b0);
  end

  // Boot finished, chain loaded, nothing entered, repair ready
  add_row(rows, 12'h300 | CREG_LRC_STATUS, "LRC_STATUS", TABLE_RO, 32'h0080_0003,
          32'h00FF_00FF, 32'h00FF_FFFF);
  add_row(rows, 12'h300 | CREG_LRC_RETRY_TIMEOUT, "LRC_RETRY_TIMEOUT", TABLE_RW, 32'd1024,
          32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_A5A5, 32'h0000_5A5A);
  add_row(rows, 12'h300 | CREG_LRC_RETRY_LIMIT, "LRC_RETRY_LIMIT", TABLE_RW, 32'd3, 32'h0000_000F,
          32'h0000_000F, 32'h0000_000C, 32'h0000_0005);
  add_row(rows, 12'h300 | CREG_LRC_COUNTS, "LRC_COUNTS", TABLE_RO, '0, 32'h00FF_FFFF,
          32'h00FF_FFFF);
  add_row(rows, 12'h300 | CREG_LRC_UNREPAIRED, "LRC_UNREPAIRED0", TABLE_RO, '0, '1, '1);
  add_row(rows, 12'h300 | (CREG_LRC_UNREPAIRED + 8'h4), "LRC_UNREPAIRED1", TABLE_RO, '0, '1, '1);
  add_row(rows, 12'h300 | CREG_LRC_LAST, "LRC_LAST", TABLE_RO, '0, 32'h0000_00C0, 32'h0000_0FFF);
  add_row(rows, 12'h300 | CREG_LRC_CHAIN, "LRC_CHAIN", TABLE_RO, '0, '0, '1);
  add_row(rows, 12'h300 | CREG_LRC_CONFIG, "LRC_CONFIG", TABLE_RW, '0, 32'h1, 32'h1, 32'h1, 32'h0);
  for (int i = 0; i < 32; i++) begin
    add_row(rows, 12'h300 | (CREG_LRC_ENTRY + 8'(4 * i)), $sformatf("LRC_ENTRY[%0d]", i),
            TABLE_RO, '0, '1, 32'h001F_FFFF, '0, '0, 1'b0);
  end

  // JTAG runs only the NI's registers and the repair enable, because each
  // of its commands takes several JTAG accesses
  foreach (rows[i]) begin
    rows[i].both_hosts = (rows[i].addr[11:8] == 4'h0 ||
                          rows[i].addr == (12'h300 | CREG_LRC_CONFIG));
  end
endfunction

// One cluster register row. The host without the lock cannot commit a
// command, so a register of the cluster can only be written by the owner.
task automatic cluster_row(input table_row_t row, input int unsigned cluster, input host_e owner);
  logic [31:0] value;
  logic [31:0] junk;
  status_e     status;
  logic [31:0] writes[$];
  string       what;
  what = $sformatf("cluster %0d %s", cluster, row.name);

  cluster_command(owner, cluster, CLUSTER_READ, row.addr, '0, value, status);
  check(status == STATUS_OK && (value & row.reset_mask) == (row.reset & row.reset_mask) &&
        (value & ~row.defined) == '0,
        $sformatf("%s at reset by %s: %s %08h, want %08h under %08h and zero outside %08h", what,
                  host_name(owner), status.name(), value, row.reset, row.reset_mask,
                  row.defined));
  if (row.access != TABLE_RW) return;

  // A commit by the host without the lock is refused. JTAG writes one
  // value and the reset value back.
  if (row.both_hosts) begin
    reg_write_no_lock(REG_INJ_COMMIT, {25'h0, VNET_CTRL, 1'b0, 4'd2}, "INJ_COMMIT",
                      other_host(owner));
  end
  if (owner == HOST_JTAG) writes = '{row.value_a, row.reset};
  else writes = '{row.value_a, row.value_b, row.reset};
  foreach (writes[w]) begin
    cluster_command(owner, cluster, CLUSTER_WRITE, row.addr, writes[w], junk, status);
    check(status == STATUS_OK, $sformatf("%s write %08h answered %s", what, writes[w],
                                         status.name()));
    cluster_command(owner, cluster, CLUSTER_READ, row.addr, '0, value, status);
    check(status == STATUS_OK && (value & row.defined) == (writes[w] & row.defined) &&
          (value & ~row.defined) == '0,
          $sformatf("%s written %08h by %s reads %s %08h", what, writes[w], host_name(owner),
                    status.name(), value));
  end
endtask

// The registers of the cluster farthest from the hub, every row from APB
// and the NI's and the repair enable from JTAG, then NI_ID of every cluster
task automatic test_cluster_regs();
  table_row_t  rows[$];
  host_e       owners[2];
  int unsigned target;
  logic [31:0] value;
  status_e     status;

  target = Clusters - 1;
  wait_alloc_boot();
  wait_chain_loaded(target);
  cluster_table(rows, target);
  owners = '{HOST_APB, HOST_JTAG};
  foreach (owners[pass]) begin
    reg_write(REG_LOCK, lock_word(LOCK_OP_CLAIM), "LOCK claim", owners[pass]);
    foreach (rows[i]) begin
      if (owners[pass] == HOST_JTAG && !rows[i].both_hosts) continue;
      cluster_row(rows[i], target, owners[pass]);
    end
    reg_write(REG_LOCK, lock_word(LOCK_OP_RELEASE), "LOCK release", owners[pass]);
  end

  reg_write(REG_LOCK, lock_word(LOCK_OP_CLAIM), "LOCK claim");
  for (int c = 0; c < Clusters; c++) begin
    cluster_command(HOST_APB, c, CLUSTER_READ, 12'h000 | CREG_NI_ID, '0, value, status);
    check(status == STATUS_OK && value[11:0] == {4'(c / MeshX), 4'(c % MeshX), 4'(c)},
          $sformatf("cluster %0d NI_ID %s %08h", c, status.name(), value));
  end
  reg_expect(REG_CQ_STATUS, '0, 32'h3F, "CQ_STATUS at the end");
endtask

// ============================================================================
// Interrupt sources
// ============================================================================

// A raised status bit: irq_o low while the enable is clear, high once it is
// set, low again when it is cleared, and the bit cleared by its own clear
task automatic irq_cycle(input irq_bit_e source, input string what);
  logic [31:0]     value;
  longint unsigned start;
  logic [31:0]     mask;
  mask  = 32'h1 << source;
  start = cycle;
  forever begin
    reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
    if ((value & mask) != 0 || cycle - start > 20_000) break;
    repeat (20) @(posedge clk);
  end
  check((value & mask) != 0, $sformatf("%s: IRQ_STATUS %08h, bit %0d not set", what, value,
                                       source));
  check((value & 32'h0000_003F & ~mask) == 0,
        $sformatf("%s: IRQ_STATUS %08h, other bits set", what, value));
  repeat (4) @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o high with the enable clear", what));

  reg_write(REG_IRQ_ENABLE, mask, "IRQ_ENABLE");
  repeat (4) @(posedge clk);
  check(irq === 1'b1, $sformatf("%s: irq_o low with the enable set", what));
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");
  repeat (4) @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o high after the enable was cleared", what));
  reg_write(REG_IRQ_ENABLE, mask, "IRQ_ENABLE");

  // The completion queue bit is a level that writing does not clear, so the
  // entry is popped
  if (source == IRQ_CQ_NONEMPTY) begin
    reg_write(REG_IRQ_STATUS, mask, "IRQ_STATUS write");
    repeat (4) @(posedge clk);
    check(irq === 1'b1, $sformatf("%s: irq_o low after a write of the level bit", what));
    reg_write(REG_CQ_POP, 32'h1, "CQ_POP");
  end else begin
    reg_write(REG_IRQ_STATUS, mask, "IRQ_STATUS clear");
  end
  repeat (4) @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o high after the clear", what));
  reg_expect(REG_IRQ_STATUS, '0, mask, $sformatf("IRQ_STATUS after the clear of %s", what));
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");
endtask

// Bits 0 to 5, each raised by its cause. Bit 7 is tested with the fuse
// registers, and bit 6 has no cause that a blank fuse store can give.
task automatic test_irq_sources();
  hw_ref_job   job;
  int unsigned target;

  target = 1;
  job_setup(64, 4);
  wait_alloc_boot();
  wait_chain_loaded(target);
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");
  reg_write(REG_IRQ_STATUS, 32'h0000_00FE, "IRQ_STATUS clear");
  reg_expect(REG_IRQ_STATUS, '0, 32'h0000_00FF, "IRQ_STATUS before the sources");
  check(irq === 1'b0, "irq_o high before the sources");

  // 0: an answer waits in the completion queue. irq_cycle pops it, so the
  // read is committed without waiting for its answer.
  commit_command(HOST_APB, target, CLUSTER_READ, 12'h000 | CREG_NI_ID, '0);
  irq_cycle(IRQ_CQ_NONEMPTY, "completion queue");
  reg_expect(REG_CQ_STATUS, '0, 32'h3F, "CQ_STATUS after the pop");

  // 1: the host fences a cluster
  reg_write(REG_CL_CTRL + 12'(4 * target), 32'h2, $sformatf("CL_CTRL[%0d] fence", target));
  wait_fence_state(target, FENCE_FENCED);
  irq_cycle(IRQ_FENCE, "fence");
  host_release(target);

  // 2: APB breaks a JTAG lock
  reg_write(REG_LOCK, lock_word(LOCK_OP_RELEASE), "LOCK release");
  reg_write(REG_LOCK, lock_word(LOCK_OP_CLAIM), "LOCK claim", HOST_JTAG);
  reg_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey), "LOCK break");
  reg_expect(REG_LOCK, 32'(HOST_APB), 32'h3, "LOCK after the break");
  irq_cycle(IRQ_LOCK_BROKEN, "lock broken");

  // 3: the owner commits a packet of no flits
  reg_write_refused(REG_INJ_COMMIT, {25'h0, VNET_CTRL, 1'b0, 4'd0}, "INJ_COMMIT of 0 flits");
  irq_cycle(IRQ_INJ_ERROR, "injection error");
  reg_expect(REG_INJ_STATUS, 32'h2, 32'h3, "INJ_STATUS after the refused commit");

  // 4: a job that asks for its interrupt ends
  set_chains(target, 8, 100);
  job = plan_job(target, 3, 300, 1'b1);
  post(target);
  ring_ctrl(target, 32'h1);
  wait_jobs(target, 1);
  check_ends(target);
  irq_cycle(IRQ_JOB_DONE, "job done");

  // 5: a job above the budget ends ERROR and stops the ring
  job = plan_job(target, 3, 4000);
  job.expect_error(JOB_CAUSE_OVER_BUDGET, JOB_END_NONE);
  reg_write(REG_POWER_BUDGET, 32'd1000, "POWER_BUDGET");
  post(target);
  wait_jobs(target, 1);
  check_ends(target);
  irq_cycle(IRQ_JOB_ERROR, "job error");
  ring_ctrl(target, 32'h4);
  irq_done_due  = 1'b0;
  irq_error_due = 1'b0;
  check_all();
endtask
