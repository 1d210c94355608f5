// ============================================================================
// tb_path_mbist.svh  MBIST tests over the host path
// ============================================================================

// A new run was seen on the cluster's SRAM bus and has ended
task automatic check_bus_run(input int unsigned cluster, input int unsigned starts_before,
                             input string what);
  check(run_starts[cluster].size() == starts_before + 1 &&
        run_ends[cluster].size() == starts_before + 1,
        $sformatf("%s: %0d runs started and %0d ended on cluster %0d, expected one", what,
                  run_starts[cluster].size() - starts_before,
                  run_ends[cluster].size() - starts_before, cluster));
endtask

// ============================================================================
// Programmed run, March C- and checkerboard from one host
// ============================================================================

task automatic test_mbist(input host_e host);
  int unsigned    cluster;
  int unsigned    sram;
  int unsigned    clean_sram;
  int unsigned    logs;
  int unsigned    starts;
  march_program_t elements;
  march_program_t none;
  march_result_t  result;
  hw_path_packet  packet;
  hw_path_packet  packets[$];

  cluster    = (host == HOST_JTAG) ? 1 % Clusters : Clusters - 1;
  sram       = 5 % Srams;
  clean_sram = 8 % Srams;
  logs       = (host == HOST_JTAG) ? 2 : MbistFailReports;
  foreach (elements[i]) elements[i] = '0;
  foreach (none[i]) none[i] = '0;
  claim(host);

  // Defects of the SRAM under test
  plant_defect(cluster, sram, make_cell_defect(DEFECT_SA0, 3, 1, 7));
  plant_defect(cluster, sram, make_cell_defect(DEFECT_SA1, 17, 2, 30));
  plant_defect(cluster, sram, make_coupling(8, 0, 4, 9, 3, 12, CF_ON_RISE, CF_INVERT));
  plant_defect(cluster, sram, make_cell_defect(DEFECT_NO_FALL, 30, 0, 0));

  // Program load by REG_WR, with no DMA job
  elements[0] = march_element(1'b0, BG_ROW, MARCH_OP_W0);
  elements[1] = march_element(1'b0, BG_ROW, MARCH_OP_R0, MARCH_OP_W1, .count(2));
  elements[2] = march_element(1'b1, BG_ROW, MARCH_OP_R1, MARCH_OP_W0, MARCH_OP_R0, .count(3));
  elements[3] = march_element(1'b0, BG_COLUMN, MARCH_OP_W1);
  elements[4] = march_element(1'b1, BG_COLUMN, MARCH_OP_R1);
  for (int i = 0; i <= 5; i++) begin
    packets.push_back(write_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_PROGRAM + 8'(4 * i)),
                                32'(elements[i])));
  end
  for (int i = 0; i <= 5; i++) begin
    if (host == HOST_JTAG && i != 2 && i != 5) continue;
    packets.push_back(read_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_PROGRAM + 8'(4 * i)),
                               32'(elements[i]), 32'h0000_FFFF));
  end
  run_packets(host, packets);
  packets.delete();

  // Programmed run on the defective SRAM
  mbist_packet(cluster, sram, 5, 2, MARCH_PROGRAMMED, 2, elements, packet, result);
  check(result.status == STATUS_FAIL, "programmed run: the defects cause no failure");
  cluster_settle();
  starts = run_starts[cluster].size();
  packets.push_back(packet);
  run_packets(host, packets);
  packets.delete();
  check_bus_run(cluster, starts, "programmed run");
  mbist_register_reads(cluster, result, logs, packets);
  run_packets(host, packets);
  packets.delete();

  // Built-in March C- on a clean SRAM
  mbist_packet(cluster, clean_sram, 4, 3, MARCH_C_MINUS, 1, none, packet, result);
  check(result.status == STATUS_OK, "March C-: clean SRAM fails in the model");
  cluster_settle();
  starts = run_starts[cluster].size();
  packets.push_back(packet);
  run_packets(host, packets);
  packets.delete();
  check_bus_run(cluster, starts, "March C-");
  mbist_register_reads(cluster, result, 1, packets);
  run_packets(host, packets);
  packets.delete();

  // A run with too many row bits is refused and never reaches the SRAM bus
  mbist_packet(cluster, sram, 11, 2, MARCH_C_MINUS, 1, none, packet, result);
  check(result.status == STATUS_ERROR, "run of 11 row bits not refused by the model");
  cluster_settle();
  starts = run_starts[cluster].size();
  packets.push_back(packet);
  run_packets(host, packets);
  packets.delete();
  check(run_starts[cluster].size() == starts, "refused MBIST_RUN ran on the SRAM bus");

  // Built-in checkerboard on the defective SRAM, at another read latency
  mbist_packet(cluster, sram, 5, 2, MARCH_CHECKER, 3, none, packet, result);
  cluster_settle();
  starts = run_starts[cluster].size();
  packets.push_back(packet);
  run_packets(host, packets);
  packets.delete();
  check_bus_run(cluster, starts, "checkerboard");
  if (host == HOST_APB) begin
    mbist_register_reads(cluster, result, logs, packets);
    run_packets(host, packets);
    packets.delete();
  end

  check_quiet(host, "after the MBIST runs");
  release_lock(host);
endtask

// ============================================================================
// Long run with a register read and a second run queued behind it
// ============================================================================

task automatic test_long_mbist();
  int unsigned     cluster;
  int unsigned     starts;
  int unsigned     ends;
  int              read_index;
  int              first_compl;
  longint unsigned start;
  longint unsigned last_sweep;
  longint unsigned released_cycle;
  longint unsigned read_cycle;
  bit              released;
  bit              is_pending;
  int unsigned     drained;
  logic [31:0]     value;
  march_program_t  none;
  march_result_t   first_result;
  march_result_t   second_result;
  hw_path_packet   first_run;
  hw_path_packet   second_run;
  hw_path_packet   scratch_read;
  hw_path_packet   packets[$];

  cluster = 2 % Clusters;
  foreach (none[i]) none[i] = '0;
  claim(HOST_APB);
  host_read(HOST_APB, REG_PROGRESS_TIMEOUT, value, "PROGRESS_TIMEOUT");
  check(value == ProgressTimeout, $sformatf("PROGRESS_TIMEOUT %0d after reset, expected %0d",
                                            value, ProgressTimeout));

  packets.push_back(write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h5C4A_7C01));
  run_packets(HOST_APB, packets);
  packets.delete();

  // About 20 times the progress timeout on a 2,048-word SRAM
  plant_defect(cluster, 3 % Srams, make_cell_defect(DEFECT_SA1, 200, 5, 9));
  mbist_packet(cluster, 3 % Srams, 8, 3, MARCH_C_MINUS, 2, none, first_run, first_result);
  mbist_packet(cluster, 4 % Srams, 6, 3, MARCH_CHECKER, 2, none, second_run, second_result);
  scratch_read = read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h5C4A_7C01);
  cluster_settle();
  starts = run_starts[cluster].size();
  ends   = run_ends[cluster].size();

  inject(HOST_APB, first_run);
  inject(HOST_APB, scratch_read);
  inject(HOST_APB, write_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_PROGRAM + 8'hC),
                             32'h0000_B5A0, STATUS_ERROR));
  inject(HOST_APB, second_run);

  // The second run is held until the first one has answered
  start          = cycle;
  last_sweep     = cycle;
  released       = 1'b0;
  released_cycle = 0;
  while (!path.idle() && cycle - start < 200_000) begin
    read_inj_status(HOST_APB, is_pending);
    if (!is_pending && !released) begin
      released       = 1'b1;
      released_cycle = cycle;
      check(run_ends[cluster].size() > ends,
            "second MBIST_RUN injected while the first run was still on the SRAM bus");
    end
    drain_cq(HOST_APB, drained);
    if (cycle - last_sweep > 1000) begin
      last_sweep = cycle;
      status_sweep(HOST_APB);
      host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
      check(value[IRQ_FENCE] == 1'b0, $sformatf("fence interrupt during the long run, IRQ_STATUS %08h",
                                                value));
    end
    if (drained == 0) repeat (5 * poll_gap) @(posedge clk);
  end
  check(path.idle(), $sformatf("answers missing: %s", path.open_text()));
  check(released, "second MBIST_RUN never injected");

  // Two runs on the bus, the second after the first, the first far past the timeout
  check(run_starts[cluster].size() == starts + 2 && run_ends[cluster].size() == ends + 2,
        $sformatf("%0d runs started and %0d ended, expected two",
                  run_starts[cluster].size() - starts, run_ends[cluster].size() - ends));
  if (run_starts[cluster].size() == starts + 2 && run_ends[cluster].size() == ends + 2) begin
    note($sformatf("first run cycles %0d to %0d, second %0d to %0d, second injected at %0d",
                   run_starts[cluster][starts], run_ends[cluster][ends],
                   run_starts[cluster][starts+1], run_ends[cluster][ends+1], released_cycle));
    check(run_ends[cluster][ends] - run_starts[cluster][starts] > 10 * ProgressTimeout,
          "first run not longer than ten progress timeouts");
    check(run_starts[cluster][starts+1] >= run_ends[cluster][ends],
          "second run started before the first ended");

    // The register read was answered while the first run went on
    read_index = history_index(cluster, scratch_read.tag, MSG_RD_DATA);
    first_compl = history_index(cluster, first_run.tag, MSG_COMPL);
    check(read_index >= 0 && first_compl >= 0 && read_index < first_compl,
          "REG_RD answer not ahead of the first run's COMPL");
    if (read_index >= 0) begin
      read_cycle = cq_history_cycle[read_index];
      check(read_cycle < run_ends[cluster][ends],
            $sformatf("REG_RD answer read at cycle %0d, after the first run ended", read_cycle));
    end
  end

  packets.delete();
  mbist_register_reads(cluster, second_result, 2, packets);
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_PROGRAM + 8'hC), 32'h0,
                             32'h0000_FFFF));
  run_packets(HOST_APB, packets);
  check_quiet(HOST_APB, "after the long run");
  release_lock(HOST_APB);
endtask
