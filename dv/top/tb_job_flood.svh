// ============================================================================
// tb_job_flood.svh  Cache report flood beside test jobs
// ============================================================================

// ============================================================================
// Settings
// ============================================================================

// Each run finds three words of three stuck-at-0 bits in three rows, which
// the two spare rows cannot cover, so every run ends in one UNREPAIRABLE
// report and six failing words
localparam int unsigned FloodRuns     = 10;
localparam int unsigned FloodRowBits  = 4;
localparam int unsigned FloodColBits  = 2;
localparam int unsigned FloodTagBase  = 8'h40;

// Runs on the bus before the cache stalls with no report read: one report
// in the report entry, two in the cache's queue, and the fourth result
// held in the analyser because the queue lacks room for two
localparam int unsigned FloodHeldRuns = 4;

// Host pacing: no completion entry is read for the first FloodHold cycles,
// then one entry is popped every FloodReadGap cycles
localparam int unsigned FloodHold     = 6_000;
localparam int unsigned FloodReadGap  = 200;

// Jobs of every cluster, run once alone and once under the flood
localparam int unsigned FloodJobs     = 3;
localparam int unsigned FloodPatterns = 14;
localparam int unsigned FloodChain    = 48;

// Limit of the job span under the flood, in percent of the span alone
localparam int unsigned FloodSlowdown = 110;

// ============================================================================
// Models and scoreboard
// ============================================================================

hw_ref_path         flood_path;
hw_ref_lrc          flood_lrc;
hw_ref_bira_rules   flood_rules;
hw_path_packet      flood_runs[FloodRuns];
lrc_report_fields_t flood_reports[$];
int unsigned        flood_reports_read;
int unsigned        flood_entries_read;
longint unsigned    flood_first_report_pop;
longint unsigned    flood_last_pop;

// Defects, geometry and the expected answers and reports of every run
task automatic flood_plan(input int unsigned cluster);
  hw_ref_march       march;
  march_program_t    none;
  march_result_t     result;
  bira_result_t      analysis;
  mbist_run_fields_t fields;
  sram_defect_t      defect;
  int unsigned       rows[3];
  int unsigned       bits[3];

  flood_path  = new(MeshX, MeshY);
  flood_lrc   = new(cluster, Srams);
  flood_rules = new();
  foreach (none[i]) none[i] = '0;
  rows = '{2, 6, 9};
  bits = '{1, 12, 23};
  flood_reports.delete();
  cluster_op(cluster, CL_OP_LATENCY, 1);
  for (int unsigned run = 0; run < FloodRuns; run++) begin
    march = new();
    march.forget_contents();
    march.set_repair('0);
    march.configure(run, FloodRowBits, FloodColBits);
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < 3; b++) begin
        defect = make_cell_defect(DEFECT_SA0, rows[r], r, bits[r] + b);
        march.add_defect(defect);
        cluster_op(cluster, CL_OP_DEFECT, run, 0, 0, defect);
      end
    end
    cluster_op(cluster, CL_OP_GEOMETRY, run, FloodRowBits, FloodColBits);
    march.run(MARCH_C_MINUS, none, result);
    analysis = flood_rules.predict(run, result.fails, flood_lrc.spare_used(run));
    check(!result.unknown_read && result.status == STATUS_FAIL && analysis.unrepairable,
          $sformatf("SRAM %0d: the models predict %s with %0d failing words, unrepairable %0b",
                    run, result.status.name(), result.count, analysis.unrepairable));
    flood_lrc.take_result(analysis);
    fields = hw_ref_path::mbist_fields(run, FloodRowBits, FloodColBits, MARCH_C_MINUS, 1);
    flood_runs[run] = flood_path.mbist_run(cluster, 8'(FloodTagBase + run), fields, result);
  end
  while (flood_lrc.reports.size() != 0) flood_reports.push_back(flood_lrc.reports.pop_front());
  check(flood_reports.size() == FloodRuns,
        $sformatf("the cache model expects %0d reports for %0d runs", flood_reports.size(),
                  FloodRuns));
  cluster_settle();
endtask

// MBIST_RUN of the next SRAM through the injection registers
task automatic flood_inject(input int unsigned run);
  logic [PayloadWidth-1:0] head;
  inj_commit_t             commit;
  head          = flood_runs[run].flits[0];
  commit        = '0;
  commit.vnet   = VNET_CTRL;
  commit.length = 4'd1;
  reg_write(REG_INJ_DATA, head[31:0], "INJ_DATA[0]");
  reg_write(REG_INJ_DATA + 12'h4, head[63:32], "INJ_DATA[1]");
  reg_write(REG_INJ_COMMIT, commit, "INJ_COMMIT");
endtask

// Oldest completion entry read, checked and popped
task automatic flood_pop(input int unsigned cluster);
  logic [31:0] info;
  logic [31:0] fields;
  logic [31:0] data;
  cq_info_t    entry;
  int          run;
  cq_expect_t  want;
  string       got;

  reg_read(REG_CQ_INFO, info, "CQ_INFO");
  reg_read(REG_CQ_FIELDS, fields, "CQ_FIELDS");
  entry = cq_info_t'(info);
  data  = '0;
  if (hw_ref_path::two_flit_answer(entry.mtype)) reg_read(REG_CQ_DATA, data, "CQ_DATA");
  reg_write(REG_CQ_POP, 32'h1, "CQ_POP");
  flood_entries_read++;
  flood_last_pop = cycle;
  got = $sformatf("CQ_INFO %08h CQ_FIELDS %08h CQ_DATA %08h", info, fields, data);

  if (entry.mtype == MSG_LRC_REPORT) begin
    if (flood_reports_read == 0) flood_first_report_pop = cycle;
    if (flood_reports_read >= flood_reports.size()) begin
      fail($sformatf("report %0d read, the cache model expects %0d: %s", flood_reports_read + 1,
                     flood_reports.size(), got));
    end else begin
      check(entry.cluster == 4'(cluster) && entry.tag == '0 &&
            fields == 32'(flood_reports[flood_reports_read]),
            $sformatf("report %0d: %s, want cluster %0d tag 00 fields %08h", flood_reports_read,
                      got, cluster, flood_reports[flood_reports_read]));
    end
    flood_reports_read++;
    return;
  end

  run = int'(entry.tag) - int'(FloodTagBase);
  if (run < 0 || run >= int'(FloodRuns) || entry.cluster != 4'(cluster)) begin
    fail($sformatf("completion entry of no flood run: %s", got));
    return;
  end
  if (flood_runs[run].seen >= flood_runs[run].answers.size()) begin
    fail($sformatf("run %0d: answer %0d read, %0d expected: %s", run, flood_runs[run].seen + 1,
                   flood_runs[run].answers.size(), got));
    return;
  end
  want = flood_runs[run].answers[flood_runs[run].seen];
  check(entry.mtype == want.entry.mtype &&
        ((fields ^ want.entry.fields) & want.fields_mask) == '0 &&
        ((data ^ want.entry.data) & want.data_mask) == '0,
        $sformatf("run %0d answer %0d: %s, want %s fields %08h data %08h", run,
                  flood_runs[run].seen, got, want.entry.mtype.name(), want.entry.fields,
                  want.entry.data));
  flood_runs[run].seen++;
endtask

function automatic int unsigned flood_answers_left();
  int unsigned count;
  count = flood_reports.size() - flood_reports_read;
  foreach (flood_runs[r]) count += flood_runs[r].answers.size() - flood_runs[r].seen;
  return count;
endfunction

// ============================================================================
// Jobs of one phase
// ============================================================================

// Every cluster's ring is disabled while its jobs are posted, so both
// phases start all rings from the same enable
task automatic flood_post_jobs(output hw_ref_job jobs[$]);
  hw_ref_job job;
  jobs.delete();
  for (int c = 0; c < Clusters; c++) begin
    ring_ctrl(c, 32'h2);
    for (int j = 0; j < int'(FloodJobs); j++) begin
      job = plan_job(c, FloodPatterns, 200, 1'b0);
      if (j == 1) job.flip_expected(FloodPatterns / 2, c, c);
      jobs.push_back(job);
    end
    post(c, FloodJobs);
  end
endtask

// Cycles from the enable to the end of each cluster's last job
function automatic void flood_spans(input hw_ref_job jobs[$], input longint unsigned enabled,
                                    output longint unsigned spans[MaxClusters]);
  foreach (spans[c]) spans[c] = 0;
  foreach (jobs[i]) begin
    if (job_ended(jobs[i]) && job_end(jobs[i]) - enabled > spans[jobs[i].cluster]) begin
      spans[jobs[i].cluster] = job_end(jobs[i]) - enabled;
    end
  end
endfunction

// ============================================================================
// Report flood beside the jobs of every cluster
// ============================================================================

task automatic test_report_flood();
  hw_ref_job       jobs[$];
  longint unsigned alone[MaxClusters];
  longint unsigned flooded[MaxClusters];
  longint unsigned enabled;
  longint unsigned start;
  longint unsigned last_end;
  longint unsigned resume;
  logic [31:0]     value;
  int unsigned     cluster;
  int unsigned     next_run;
  int unsigned     runs_before;
  int unsigned     held_level;
  bit              held_checked;

  cluster = 1 % Clusters;
  job_setup(64, 8);
  mem_setting(MEM_READY_CHANCE, 100);
  mem_setting(MEM_READ_LATENCY, 100);
  for (int c = 0; c < Clusters; c++) set_chains(c, FloodChain, 100);
  wait_chain_loaded(cluster);
  flood_plan(cluster);
  flood_reports_read     = 0;
  flood_entries_read     = 0;
  flood_first_report_pop = 0;
  flood_last_pop         = 0;

  // Jobs alone
  flood_post_jobs(jobs);
  enabled = cycle;
  enable_all();
  wait_all(100_000);
  flood_spans(jobs, enabled, alone);
  check_all();

  // The same jobs while the cluster floods reports. The host reads nothing
  // for the hold, then pops one entry at a time.
  flood_post_jobs(jobs);
  runs_before  = run_starts[cluster].size();
  next_run     = 0;
  held_checked = 1'b0;
  flood_inject(next_run++);
  enabled = cycle;
  enable_all();
  start = cycle;
  while ((next_run < FloodRuns || flood_answers_left() != 0) && cycle - start < 150_000) begin
    if (next_run < FloodRuns) begin
      reg_read(REG_INJ_STATUS, value, "INJ_STATUS");
      if (value[0] == 1'b0) flood_inject(next_run++);
    end
    if (cycle - start >= FloodHold) begin
      reg_read(REG_CQ_STATUS, value, "CQ_STATUS");
      if (!held_checked) begin
        // Answers of the held runs and their one report, less the COMPL
        // of the last run, which waits for the cache
        held_level = 1;
        for (int r = 0; r < int'(FloodHeldRuns); r++) held_level += flood_runs[r].answers.size();
        held_level--;
        $display("MEASURE report flood hold: %0d runs on the bus, the last from cycle %0d, %0d completion entries and %0d runs committed at cycle %0d",
                 run_starts[cluster].size() - runs_before,
                 run_starts[cluster][run_starts[cluster].size()-1] - start, value[5:0], next_run,
                 cycle - start);
        check(run_starts[cluster].size() - runs_before == FloodHeldRuns,
              $sformatf("%0d runs on the SRAM bus with no report read, want %0d",
                        run_starts[cluster].size() - runs_before, FloodHeldRuns));
        check(value[5:0] == 6'(held_level),
              $sformatf("CQ_STATUS %08h with no report read, want %0d entries", value,
                        held_level));
        held_checked = 1'b1;
      end
      if (value[5:0] != 0) flood_pop(cluster);
    end
    repeat (FloodReadGap) @(posedge clk);
  end
  wait_all(20_000);
  flood_spans(jobs, enabled, flooded);
  last_end = 0;
  foreach (jobs[i]) if (job_end(jobs[i]) > last_end) last_end = job_end(jobs[i]);
  check_all();

  // Every report and answer read, nothing counted or dropped
  check(flood_answers_left() == 0 && flood_reports_read == FloodRuns,
        $sformatf("%0d of %0d reports and %0d entries in all read, %0d expected entries left",
                  flood_reports_read, FloodRuns, flood_entries_read, flood_answers_left()));
  reg_read(REG_SCHED_STATUS, value, "SCHED_STATUS");
  check(value[5:0] == 0 && value[15:8] == 0 && value[23:16] == 0,
        $sformatf("SCHED_STATUS %08h after the flood: entries reserved, or messages counted or dropped",
                  value));
  reg_expect(REG_CQ_STATUS, 32'h0, 32'h0000_003F, "CQ_STATUS after the flood");
  reg_expect(REG_INJ_STATUS, 32'h0, 32'h0000_0003, "INJ_STATUS after the flood");
  check(run_starts[cluster].size() - runs_before == FloodRuns,
        $sformatf("%0d runs on the SRAM bus, want %0d", run_starts[cluster].size() - runs_before,
                  FloodRuns));

  // The cache resumed with the first report read: the run behind the held
  // one starts before the host's next pop
  resume = (run_starts[cluster].size() > runs_before + FloodHeldRuns) ?
           run_starts[cluster][runs_before + FloodHeldRuns] - flood_first_report_pop : 0;
  $display("MEASURE report flood resume: run %0d on the bus %0d cycles after the first report was popped",
           FloodHeldRuns + 1, resume);
  check(flood_first_report_pop != 0 && resume > 0 && resume < FloodReadGap,
        $sformatf("run %0d started %0d cycles after the first report was popped, want under %0d",
                  FloodHeldRuns + 1, resume, FloodReadGap));

  // The jobs ran under the flood and kept their rate
  $display("MEASURE report flood: %0d reports and %0d entries read in %0d cycles, last job end %0d cycles after the enable, last pop at %0d",
           flood_reports_read, flood_entries_read, flood_last_pop - start, last_end - enabled,
           flood_last_pop - start);
  check(last_end < flood_last_pop && last_end > start + FloodHold,
        $sformatf("jobs ended at cycle %0d, outside the flood from %0d to %0d", last_end,
                  start + FloodHold, flood_last_pop));
  for (int c = 0; c < Clusters; c++) begin
    $display("MEASURE report flood: cluster %0d jobs span %0d cycles alone, %0d under the flood (%0d %%)%s",
             c, alone[c], flooded[c], (alone[c] == 0) ? 0 : (100 * flooded[c]) / alone[c],
             (c == cluster) ? ", flooding cluster" : "");
    check(alone[c] != 0 && 100 * flooded[c] <= FloodSlowdown * alone[c],
          $sformatf("cluster %0d: jobs span %0d cycles under the flood, %0d alone, above %0d %%", c,
                    flooded[c], alone[c], FloodSlowdown));
  end
endtask
