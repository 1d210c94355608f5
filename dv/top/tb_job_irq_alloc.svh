// ============================================================================
// tb_job_irq_alloc.svh  Allocator error interrupt from fuse faults
// ============================================================================

// ============================================================================
// Settings
// ============================================================================

// The store boots with every record lost but the top three, so two grants
// and one relocation use up the free records
localparam int unsigned         FaultFreeRecords = 3;
localparam int unsigned         FaultRowBits     = 4;
localparam int unsigned         FaultColBits     = 2;
localparam int unsigned         FaultRetryLimit  = 1;
localparam logic [TagWidth-1:0] FaultTagBase     = 8'h60;

// Quota of the faulty cluster in the first phase and after the reserve is
// given back
localparam int unsigned         FaultQuotaFirst  = 3;
localparam int unsigned         FaultQuotaSecond = 2;

// Raw records that the boot read classifies as lost: one marker blown, and
// a valid record with two bits flipped, which is uncorrectable
localparam logic [31:0]         FaultOneMarker   = 32'h0040_0000;
localparam logic [31:0]         FaultDoubleFlip  = 32'h0000_0003;

// ============================================================================
// Models
// ============================================================================

hw_ref_alloc      fault_alloc;
hw_ref_fuse_image fault_image;
hw_ref_path       fault_path;
hw_ref_lrc        fault_lrc;
hw_ref_bira_rules fault_rules;

// Allocator error events the model had raised at the last IRQ_STATUS clear
int unsigned      fault_raises_seen;

// ============================================================================
// Allocator registers against the model
// ============================================================================

task automatic fault_check_alloc(input string where);
  logic [31:0] value;
  reg_read(REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  check(value == fault_alloc.status_word(fault_alloc.waiting_count() != 0),
        $sformatf("%s: ALLOC_STATUS %08h, expected %08h", where, value,
                  fault_alloc.status_word(fault_alloc.waiting_count() != 0)));
  reg_read(REG_ALLOC_COUNTS, value, "ALLOC_COUNTS");
  check(value == fault_alloc.counts_word(), $sformatf("%s: ALLOC_COUNTS %08h, expected %08h", where,
                                                    value, fault_alloc.counts_word()));
  reg_read(REG_ALLOC_FUSE, value, "ALLOC_FUSE");
  check(value == fault_alloc.fuse_word(), $sformatf("%s: ALLOC_FUSE %08h, expected %08h", where,
                                                  value, fault_alloc.fuse_word()));
  reg_read(REG_ALLOC_FUSE_RESULT, value, "ALLOC_FUSE_RESULT");
  check(value == fault_alloc.result_word(),
        $sformatf("%s: ALLOC_FUSE_RESULT %08h, expected %08h", where, value,
                  fault_alloc.result_word()));
  for (int c = 0; c < Clusters; c++) begin
    reg_read(REG_ALLOC_ACTIVE + 12'(4 * c), value, "ALLOC_ACTIVE");
    check(value == fault_alloc.active_word(c),
          $sformatf("%s: ALLOC_ACTIVE[%0d] %08h, expected %08h", where, c, value,
                    fault_alloc.active_word(c)));
  end
  for (int k = 0; k < (FuseRecords + 15) / 16; k++) begin
    reg_read(REG_ALLOC_STATE + 12'(4 * k), value, "ALLOC_STATE");
    check(value == fault_alloc.state_word(k),
          $sformatf("%s: ALLOC_STATE[%0d] %08h, expected %08h", where, k, value,
                    fault_alloc.state_word(k)));
  end
  for (int r = 0; r < FuseRecords; r++) begin
    if (fault_alloc.state[r] == RECORD_FREE) continue;
    reg_read(REG_ALLOC_SHADOW + 12'(4 * r), value, "ALLOC_SHADOW");
    check(((value ^ fault_alloc.shadow[r]) & fault_alloc.shadow_mask[r]) == 0,
          $sformatf("%s: ALLOC_SHADOW[%0d] %08h, expected %08h under %08h", where, r, value,
                    fault_alloc.shadow[r], fault_alloc.shadow_mask[r]));
  end
endtask

// Staged quota for one cluster, zero for the others, no caps, then the commit
task automatic fault_settings(input int unsigned cluster, input int unsigned quota);
  alloc_setting_t  setting;
  alloc_ctrl_t     control;
  logic [31:0]     value;
  longint unsigned start;
  bit              accepted;
  for (int c = 0; c < Clusters; c++) begin
    setting       = '0;
    setting.quota = OwnedWidth'((c == int'(cluster)) ? quota : 0);
    reg_write(REG_ALLOC_SETTING + 12'(4 * c), 32'(setting), $sformatf("ALLOC_SETTING[%0d]", c));
    fault_alloc.write_setting(c, 32'(setting));
  end
  control        = '0;
  control.commit = 1'b1;
  reg_write(REG_ALLOC_CTRL, 32'(control), "ALLOC_CTRL commit");
  accepted = fault_alloc.commit();
  check(accepted, $sformatf("the model rejects quota %0d for cluster %0d", quota, cluster));
  start = cycle;
  do begin
    reg_read(REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  end while (value[6] && cycle - start < 10_000);
  fault_check_alloc($sformatf("after the commit of quota %0d", quota));
endtask

// A condition that still holds sets its sticky bit again in the next cycle,
// which is a rise of the bit like any other
task automatic fault_clear_sticky();
  alloc_ctrl_t control;
  control       = '0;
  control.clear = 1'b1;
  reg_write(REG_ALLOC_CTRL, 32'(control), "ALLOC_CTRL clear");
  fault_alloc.clear_sticky();
  if (fault_alloc.free_count() < fault_alloc.unused_quota()) fault_alloc.set_reserve_broken();
  repeat (8) @(posedge clk);
endtask

// ============================================================================
// Repair request from an MBIST run
// ============================================================================

// One stuck-at-0 cell in an SRAM of the cluster, found by March C-. The
// allocator grants the one spare asked for, and the record taken is returned
// once the allocator shows it waiting.
task automatic fault_repair(input int unsigned cluster, input int unsigned sram,
                          input logic [TagWidth-1:0] tag, output int record);
  hw_ref_march             march;
  march_program_t          none;
  march_result_t           result;
  bira_result_t            analysis;
  sram_defect_t            defect;
  hw_path_packet           packet;
  repair_t                 repair;
  logic [7:0]              number;
  alloc_msg_t              answer;
  spare_grant_fields_t     grant;
  logic [PayloadWidth-1:0] head;
  inj_commit_t             commit;
  logic [31:0]             info;
  logic [31:0]             fields;
  logic [31:0]             data;
  logic [31:0]             value;
  cq_info_t                entry;
  cq_expect_t              want;
  longint unsigned         start;

  // Defect, geometry and the models' prediction
  foreach (none[i]) none[i] = '0;
  march = new();
  march.forget_contents();
  march.set_repair('0);
  march.configure(sram, FaultRowBits, FaultColBits);
  defect = make_cell_defect(DEFECT_SA0, 5 + sram, 1, 7 + sram);
  march.add_defect(defect);
  cluster_op(cluster, CL_OP_LATENCY, 1);
  cluster_op(cluster, CL_OP_DEFECT, sram, 0, 0, defect);
  cluster_op(cluster, CL_OP_GEOMETRY, sram, FaultRowBits, FaultColBits);
  cluster_settle();
  march.run(MARCH_C_MINUS, none, result);
  analysis = fault_rules.predict(sram, result.fails, fault_lrc.spare_used(sram));
  check(!result.unknown_read && result.status == STATUS_FAIL && !analysis.unrepairable,
        $sformatf("SRAM %0d: the models predict %s with %0d failing words, unrepairable %0b", sram,
                  result.status.name(), result.count, analysis.unrepairable));
  fault_lrc.take_result(analysis);
  check(fault_lrc.to_request.size() == 1,
        $sformatf("SRAM %0d: the cache model asks for %0d spares, want 1", sram,
                  fault_lrc.to_request.size()));
  record = -1;
  if (fault_lrc.next_request(repair, number)) begin
    void'(fault_alloc.request(fault_alloc.req_payload(cluster, number, repair), 1, answer));
    check(answer.mtype == MSG_SPARE_GRANT,
          $sformatf("SRAM %0d: the allocator model answers %s", sram, answer.mtype.name()));
    grant  = spare_grant_fields_t'(answer.fields);
    record = int'(grant.record);
    fault_lrc.granted();
  end
  check(fault_lrc.reports.size() == 0, $sformatf("SRAM %0d: the cache model expects %0d reports",
                                               sram, fault_lrc.reports.size()));
  packet = fault_path.mbist_run(cluster, tag,
                              hw_ref_path::mbist_fields(sram, FaultRowBits, FaultColBits,
                                                        MARCH_C_MINUS, 1), result);

  // MBIST_RUN through the injection registers
  head          = packet.flits[0];
  commit        = '0;
  commit.vnet   = VNET_CTRL;
  commit.length = 4'd1;
  reg_write(REG_INJ_DATA, head[31:0], "INJ_DATA[0]");
  reg_write(REG_INJ_DATA + 12'h4, head[63:32], "INJ_DATA[1]");
  reg_write(REG_INJ_COMMIT, commit, "INJ_COMMIT");

  // Every answer of the run, in the order of the path model
  start = cycle;
  while (packet.seen < packet.answers.size() && cycle - start < 40_000) begin
    reg_read(REG_CQ_STATUS, value, "CQ_STATUS");
    if (value[5:0] == 0) begin
      repeat (20) @(posedge clk);
      continue;
    end
    reg_read(REG_CQ_INFO, info, "CQ_INFO");
    reg_read(REG_CQ_FIELDS, fields, "CQ_FIELDS");
    entry = cq_info_t'(info);
    data  = '0;
    if (hw_ref_path::two_flit_answer(entry.mtype)) reg_read(REG_CQ_DATA, data, "CQ_DATA");
    reg_write(REG_CQ_POP, 32'h1, "CQ_POP");
    want = packet.answers[packet.seen];
    check(entry.mtype == want.entry.mtype && entry.tag == tag && entry.cluster == 4'(cluster) &&
          ((fields ^ want.entry.fields) & want.fields_mask) == '0 &&
          ((data ^ want.entry.data) & want.data_mask) == '0,
          $sformatf("SRAM %0d answer %0d: CQ_INFO %08h CQ_FIELDS %08h CQ_DATA %08h, want %s fields %08h data %08h",
                    sram, packet.seen, info, fields, data, want.entry.mtype.name(),
                    want.entry.fields, want.entry.data));
    packet.seen++;
  end
  check(packet.seen == packet.answers.size(),
        $sformatf("SRAM %0d: %0d of %0d answers of the run", sram, packet.seen,
                  packet.answers.size()));

  // The grant, as a waiting record
  start = cycle;
  do begin
    reg_read(REG_ALLOC_COUNTS, value, "ALLOC_COUNTS");
    if (value != fault_alloc.counts_word()) repeat (50) @(posedge clk);
  end while (value != fault_alloc.counts_word() && cycle - start < 20_000);
  check(value == fault_alloc.counts_word(),
        $sformatf("SRAM %0d: ALLOC_COUNTS %08h, expected %08h after the grant", sram, value,
                  fault_alloc.counts_word()));
  note($sformatf("cluster %0d SRAM %0d granted record %0d", cluster, sram, record));
endtask

// A data bit of the record's target stuck at 0, in the macro and its model
task automatic fault_plant(input int record);
  logic [31:0] ones;
  int          index;
  if (record < 0) return;
  ones  = fault_alloc.target[record] & ~AllocMarkerMask;
  index = -1;
  for (int b = 31; b >= 0; b--) if (ones[b]) index = b;
  check(index >= 0, $sformatf("record %0d: target %08h has no data bit to fail", record,
                              fault_alloc.target[record]));
  if (index < 0) return;
  u_harness.u_fuse.add_stuck0(record, index);
  fault_image.stuck0[record][index] = 1'b1;
  note($sformatf("record %0d: bit %0d stuck at 0", record, index));
endtask

// ============================================================================
// Fuse commit and the allocator error interrupt
// ============================================================================

// A fuse commit programs the waiting records. Its fuse operations and the
// fuse contents follow the model, which also says whether bit 6 is due.
task automatic fault_fuse_commit(input string where);
  alloc_fuse_commit_t start_word;
  alloc_fuse_op_t     expected[$];
  logic [31:0]        value;
  longint unsigned    start;
  bit                 same;
  int unsigned        wrong;

  reg_expect(REG_IRQ_STATUS, '0, 32'h0000_00FF, $sformatf("IRQ_STATUS before %s", where));
  u_harness.u_fuse.clear_log();
  start_word       = '0;
  start_word.start = 1'b1;
  reg_write(REG_ALLOC_FUSE_COMMIT, 32'(start_word), "ALLOC_FUSE_COMMIT");
  check(fault_alloc.fuse_commit(), "the model refuses the fuse commit");
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    reg_read(REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  end while ((value[7] || value[5]) && cycle - start < 200_000);
  check(!value[7] && !value[5], $sformatf("%s: fuse commit not ended, ALLOC_STATUS %08h", where,
                                          value));

  fault_alloc.program_all(fault_image, expected);
  same = (expected.size() == u_harness.u_fuse.ops.size());
  foreach (expected[i]) begin
    if (i >= u_harness.u_fuse.ops.size()) break;
    if (expected[i].write != u_harness.u_fuse.ops[i].write ||
        expected[i].record != u_harness.u_fuse.ops[i].record ||
        (expected[i].write && expected[i].bit_index != u_harness.u_fuse.ops[i].bit_index)) begin
      if (same) begin
        fail($sformatf("%s: fuse operation %0d %s record %0d bit %0d, expected %s record %0d bit %0d",
                       where, i, u_harness.u_fuse.ops[i].write ? "write" : "read",
                       u_harness.u_fuse.ops[i].record, u_harness.u_fuse.ops[i].bit_index,
                       expected[i].write ? "write" : "read", expected[i].record,
                       expected[i].bit_index));
      end
      same = 1'b0;
    end
  end
  check(same, $sformatf("%s: %0d fuse operations, the model expects %0d", where,
                        u_harness.u_fuse.ops.size(), expected.size()));
  wrong = 0;
  for (int r = 0; r < FuseRecords; r++) begin
    if (u_harness.u_fuse.contents(r) != fault_image.read(r)) begin
      if (wrong == 0) begin
        fail($sformatf("%s: fuse record %0d holds %08h, expected %08h", where, r,
                       u_harness.u_fuse.contents(r), fault_image.read(r)));
      end
      wrong++;
    end
  end
  checks++;
  note($sformatf("%s: %0d fuse operations, %0d programmed, %0d failed, free %0d, unused quota %0d",
                 where, expected.size(), fault_alloc.programmed, fault_alloc.verify_failures,
                 fault_alloc.free_count(), fault_alloc.unused_quota()));
  fault_check_alloc($sformatf("after %s", where));
endtask

// Bit 6 set with bit 7 beside it and no other, irq_o low while masked and
// high while enabled. The fuse-done bit is cleared and the enable of bit 6
// is left set.
task automatic fault_irq_raised(input string where);
  logic [31:0] value;
  check(fault_alloc.error_raises > fault_raises_seen,
        $sformatf("%s: the model raised no allocator error", where));
  check(fault_alloc.done_raises != 0, $sformatf("%s: the model raised no fuse-done event", where));
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[7:0] == 8'hC0, $sformatf("%s: IRQ_STATUS %08h, want bits 6 and 7 alone", where,
                                       value));
  repeat (4) @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o high with every enable clear", where));
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FUSE_DONE, "IRQ_STATUS clear of bit 7");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ALLOC_ERROR, 32'h0000_00FF,
             $sformatf("IRQ_STATUS %s, bit 7 cleared", where));

  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ALLOC_ERROR, "IRQ_ENABLE");
  repeat (4) @(posedge clk);
  check(irq === 1'b1, $sformatf("%s: irq_o low with bit 6 enabled", where));
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");
  repeat (4) @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o high after the enable was cleared", where));
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ALLOC_ERROR, "IRQ_ENABLE");
  repeat (4) @(posedge clk);
  check(irq === 1'b1, $sformatf("%s: irq_o low with bit 6 enabled again", where));
endtask

// Write of one to bit 6: irq_o falls and the bit reads clear
task automatic fault_irq_clear(input string where);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_ALLOC_ERROR, "IRQ_STATUS clear of bit 6");
  repeat (4) @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o high after the clear of bit 6", where));
  reg_expect(REG_IRQ_STATUS, '0, 32'h0000_00FF, $sformatf("IRQ_STATUS after %s", where));
  fault_raises_seen = fault_alloc.error_raises;
endtask

// ============================================================================
// Test
// ============================================================================

// The store boots with only the top three records free, and the farthest
// cluster gets a reserve of all three. A record that fails its programming
// is relocated into the reserve (reserve_broken), and a later one finds no
// record left (fuse_no_spare). Each raises interrupt bit 6. With
// clear_while_short the sticky bit is also cleared while the reserve is
// still short.
task automatic test_irq_alloc(input bit clear_while_short);
  logic [31:0]      raw[];
  logic [31:0]      value;
  status_e          status;
  alloc_fuse_ctrl_t fuse_control;
  int unsigned      target;
  int unsigned      first_free;
  int               record;
  bit               in_order;

  target          = Clusters - 1;
  first_free      = FuseRecords - FaultFreeRecords;
  fault_alloc       = new(MeshX, MeshY, Srams, FuseRecords);
  fault_image       = new(FuseRecords);
  fault_path        = new(MeshX, MeshY);
  fault_lrc         = new(target, Srams);
  fault_rules       = new();
  fault_raises_seen = 0;

  // Lost records below the free ones, in place before a fabric reset, so
  // the boot read after it finds them
  #0.3;
  rst_n = 1'b0;
  for (int r = 0; r < int'(first_free); r++) begin
    value = (r % 2 == 0) ? FaultOneMarker :
            hw_ref_alloc::make_record(r % Clusters, '0) ^ FaultDoubleFlip;
    fault_image.blown[r] = value;
    u_harness.u_fuse.preload(r, value);
  end
  repeat (16) @(posedge clk);
  u_harness.u_fuse.clear_log();
  #0.3;
  rst_n = 1'b1;

  // Boot: one read of each record in order, the low records lost
  raw = new[FuseRecords];
  foreach (raw[r]) raw[r] = fault_image.read(r);
  fault_alloc.boot(raw);
  check(fault_alloc.lost_count() == first_free && fault_alloc.free_count() == FaultFreeRecords,
        $sformatf("the model boots %0d lost and %0d free records", fault_alloc.lost_count(),
                  fault_alloc.free_count()));
  wait_alloc_boot(60_000);
  fault_alloc.boot_done = 1'b1;
  fault_lrc.finish_boot();
  in_order = (u_harness.u_fuse.ops.size() == FuseRecords);
  foreach (u_harness.u_fuse.ops[i]) begin
    if (u_harness.u_fuse.ops[i].write || u_harness.u_fuse.ops[i].record != RecordWidth'(i))
      in_order = 1'b0;
  end
  check(in_order, $sformatf("boot read: %0d fuse operations, want one read of each of %0d records in order",
                            u_harness.u_fuse.ops.size(), FuseRecords));
  wait_chain_loaded(target);
  claim();
  fault_check_alloc("after the boot");
  reg_expect(REG_IRQ_STATUS, '0, 32'h0000_00FF, "IRQ_STATUS after the boot");
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");

  // Every free record reserved for the target cluster. Records are
  // programmed by fuse commits, with one retry round.
  fault_settings(target, FaultQuotaFirst);
  fuse_control             = '0;
  fuse_control.retry_limit = FuseRetryWidth'(FaultRetryLimit);
  reg_write(REG_ALLOC_FUSE_CTRL, 32'(fuse_control), "ALLOC_FUSE_CTRL");
  fault_alloc.write_fuse_ctrl(32'(fuse_control));

  // First fault: the granted record fails and takes a reserved record as
  // its replacement, so fewer records are free than the unused quota
  fault_repair(target, 0, FaultTagBase, record);
  fault_check_alloc("after the first grant");
  fault_plant(record);
  fault_fuse_commit("the first fuse commit");
  check(fault_alloc.reserve_broken && !fault_alloc.fuse_no_spare &&
        fault_alloc.free_count() < fault_alloc.unused_quota(),
        "the model does not break the reserve with the first fault");
  fault_irq_raised("reserve broken");

  // The interrupt bit clears while the sticky bit stays
  fault_irq_clear("the first clear of reserve broken");
  fault_check_alloc("after the interrupt clear of reserve broken");

  // A clear of the sticky bit while the reserve is still short sets it again
  // in the next cycle, which is a new rise and raises bit 6 again
  if (clear_while_short) begin
    fault_clear_sticky();
    check(fault_alloc.reserve_broken && fault_alloc.error_raises > fault_raises_seen,
          "the model does not set reserve broken again");
    fault_check_alloc("after a sticky clear with the reserve short");
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ALLOC_ERROR, 32'h0000_00FF,
               "IRQ_STATUS after a sticky clear with the reserve short");
    check(irq === 1'b1, "irq_o low after reserve broken was set again");
    fault_irq_clear("the second clear of reserve broken");
  end

  // A smaller quota ends the shortfall, and the sticky bit then stays clear
  fault_settings(target, FaultQuotaSecond);
  check(fault_alloc.free_count() >= fault_alloc.unused_quota(),
        "the model keeps the reserve short after the smaller quota");
  fault_clear_sticky();
  fault_check_alloc("after reserve broken was cleared");
  reg_expect(REG_IRQ_STATUS, '0, 32'h0000_00FF, "IRQ_STATUS after reserve broken was cleared");
  check(irq === 1'b0, "irq_o high after reserve broken was cleared");
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");

  // Second fault: the last free record fails and nothing is left to take
  // its repair
  fault_repair(target, 1, FaultTagBase + 8'd1, record);
  fault_check_alloc("after the second grant");
  fault_plant(record);
  fault_fuse_commit("the second fuse commit");
  check(fault_alloc.fuse_no_spare && !fault_alloc.reserve_broken && fault_alloc.free_count() == 0,
        "the model finds a spare for the second fault");
  fault_irq_raised("no spare");

  // The sticky bit clears for good, and the interrupt bit stays until its
  // own clear
  fault_clear_sticky();
  fault_check_alloc("after no spare was cleared");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ALLOC_ERROR, 32'h0000_00FF,
             "IRQ_STATUS after the sticky clear of no spare");
  check(irq === 1'b1, "irq_o low before the clear of bit 6");
  fault_irq_clear("the clear of no spare");
  reg_write(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");

  // The cache keeps both repairs, and the wrappers hold them
  cluster_command(HOST_APB, target, CLUSTER_READ, 12'h300 | CREG_LRC_STATUS, '0, value,
                  status);
  check(status == STATUS_OK && value == fault_lrc.quiet_status(),
        $sformatf("cluster %0d LRC_STATUS %s %08h, expected %08h", target, status.name(),
                  value, fault_lrc.quiet_status()));
  for (int i = 0; i < 2; i++) begin
    cluster_command(HOST_APB, target, CLUSTER_READ, 12'h300 | (CREG_LRC_ENTRY + 8'(4 * i)), '0,
                    value, status);
    check(status == STATUS_OK && value == fault_lrc.entry_word(i),
          $sformatf("cluster %0d LRC_ENTRY[%0d] %s %08h, expected %08h", target, i,
                    status.name(), value, fault_lrc.entry_word(i)));
  end
  cluster_op(target, CL_OP_SNAPSHOT, 0);
  cluster_settle();
  for (int s = 0; s < 2; s++) begin
    check(u_harness.active_words[target][s] == fault_lrc.chain_word(s),
          $sformatf("cluster %0d SRAM %0d repair register %h, expected %h", target, s,
                    u_harness.active_words[target][s], fault_lrc.chain_word(s)));
  end
  reg_expect(REG_CQ_STATUS, '0, 32'h3F, "CQ_STATUS at the end");
  reg_expect(REG_IRQ_STATUS, '0, 32'h0000_00FF, "IRQ_STATUS at the end");
endtask
