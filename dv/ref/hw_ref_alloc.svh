// ============================================================================
// hw_ref_alloc.svh  Allocator accounting and fuse programming model
// ============================================================================

// ============================================================================
// Types
// ============================================================================

localparam int unsigned AllocMarkerLow = 22;
localparam logic [31:0] AllocMarkerMask = 32'h01C0_0000;
localparam int unsigned AllocSaturate = 255;

typedef enum int unsigned {
  ALLOC_ANSWER,
  ALLOC_STALE,
  ALLOC_MALFORMED
} alloc_class_e;

// Which row of the boot table decided a record
typedef enum int unsigned {
  BOOT_FREE,
  BOOT_LOST_MARKERS,
  BOOT_LOST_UNCORRECTABLE,
  BOOT_LOST_FIELDS,
  BOOT_LOST_CEILING,
  BOOT_OWNED
} alloc_boot_class_e;

typedef enum int unsigned {
  ECC_CLEAN,
  ECC_CORRECTED,
  ECC_UNCORRECTABLE
} alloc_ecc_e;

// One RSP message as the allocator must send it
typedef struct packed {
  msg_type_e               mtype;
  logic [ClusterWidth-1:0] cluster;
  logic [TagWidth-1:0]     tag;
  logic [FieldsWidth-1:0]  fields;
} alloc_msg_t;

// One fuse operation; rdata is not compared for writes
typedef struct packed {
  logic                   write;
  logic [RecordWidth-1:0] record;
  logic [4:0]             bit_index;
} alloc_fuse_op_t;

// ============================================================================
// Fuse store as the reference sees it, with the same faults as the macro model
// ============================================================================

class hw_ref_fuse_image;

  int unsigned        records;
  logic        [31:0] blown      [];
  logic        [31:0] stuck0     [];
  logic        [31:0] stuck1     [];
  logic        [31:0] weak_mask  [];
  logic        [31:0] weak_hit   [];
  logic        [31:0] weakened   [];
  int unsigned        pulses;
  int unsigned        loss_pulse;
  bit                 loss_armed;

  function new(int unsigned records);
    this.records = records;
    blown        = new[records];
    stuck0       = new[records];
    stuck1       = new[records];
    weak_mask    = new[records];
    weak_hit     = new[records];
    weakened     = new[records];
    pulses       = 0;
    blank();
  endfunction

  function void blank();
    foreach (blown[r]) begin
      blown[r]    = '0;
      weak_hit[r] = '0;
      weakened[r] = '0;
    end
    clear_faults();
  endfunction

  function void clear_faults();
    foreach (stuck0[r]) begin
      stuck0[r] = '0;
      stuck1[r] = '0;
      weak_mask[r] = '0;
    end
    loss_armed = 1'b0;
  endfunction

  function hw_ref_fuse_image copy();
    hw_ref_fuse_image twin;
    twin            = new(records);
    twin.blown      = blown;
    twin.stuck0     = stuck0;
    twin.stuck1     = stuck1;
    twin.weak_mask  = weak_mask;
    twin.weak_hit   = weak_hit;
    twin.weakened   = weakened;
    twin.pulses     = pulses;
    twin.loss_pulse = loss_pulse;
    twin.loss_armed = loss_armed;
    return twin;
  endfunction

  function logic [31:0] read(int unsigned record);
    return blown[record] | stuck1[record];
  endfunction

  // A pulse below the macro's minimum times leaves its bit weak, reading unblown
  function void pulse(int unsigned record, int unsigned index, bit good = 1'b1);
    pulses++;
    if (loss_armed && pulses >= loss_pulse) return;
    if (stuck0[record][index]) return;
    if (!good) begin
      if (!blown[record][index]) weakened[record][index] = 1'b1;
      return;
    end
    if (weak_mask[record][index] && !weak_hit[record][index]) begin
      weak_hit[record][index] = 1'b1;
      return;
    end
    blown[record][index]    = 1'b1;
    weakened[record][index] = 1'b0;
  endfunction

endclass

// ============================================================================
// Allocator model
// ============================================================================

class hw_ref_alloc;

  int unsigned                      mesh_x;
  int unsigned                      mesh_y;
  int unsigned                      clusters;
  int unsigned                      srams;
  int unsigned                      records;

  // Records
  record_state_e                    state             [];
  logic              [        31:0] shadow            [];
  logic              [        31:0] shadow_mask       [];
  logic              [        31:0] target            [];
  int unsigned                      owner             [];
  alloc_boot_class_e                boot_class        [];
  alloc_ecc_e                       boot_ecc          [];

  // Per-cluster mailbox state and settings
  logic              [TagWidth-1:0] last_tag          [];
  bit                               answer_valid      [];
  bit                               answer_grant      [];
  logic              [         6:0] answer_value      [];
  int unsigned                      owned             [];
  int unsigned                      quota             [];
  int unsigned                      cap               [];
  int unsigned                      staged_quota      [];
  int unsigned                      staged_cap        [];

  // Status and counters
  bit                               boot_done;
  bit                               settings_reject;
  bit                               reserve_broken;
  bit                               protocol_error;
  bit                               fuse_no_spare;
  int unsigned                      stale_count;
  int unsigned                      programmed;
  int unsigned                      verify_failures;
  int unsigned                      retried;

  // Fuse programming controls, fuse commit and its counts
  bit                               program_on_grant;
  int unsigned                      retry_limit;
  int unsigned                      read_strobe;
  int unsigned                      program_pulse;
  int unsigned                      recovery;
  bit                               commit_active;
  bit                               commit_refused;
  int unsigned                      result_programmed;
  int unsigned                      result_retried;
  int unsigned                      result_relocated;

  // Interrupt events: raises are the least the allocator sends, causes the most
  int unsigned                      error_raises;
  int unsigned                      error_causes;
  int unsigned                      done_raises;

  // Statistics for the test's summary, kept across resets
  int unsigned                      grants;
  int unsigned                      refusals          [4 ];
  int unsigned                      duplicates;
  int unsigned                      commits_accepted;
  int unsigned                      commits_rejected;

  alloc_msg_t                       boot_msgs         [$ ];

  function new(int unsigned mesh_x, int unsigned mesh_y, int unsigned srams, int unsigned records);
    this.mesh_x   = mesh_x;
    this.mesh_y   = mesh_y;
    this.clusters = mesh_x * mesh_y;
    this.srams    = srams;
    this.records  = records;
    state         = new[records];
    shadow        = new[records];
    shadow_mask   = new[records];
    target        = new[records];
    owner         = new[records];
    boot_class    = new[records];
    boot_ecc      = new[records];
    last_tag      = new[clusters];
    answer_valid  = new[clusters];
    answer_grant  = new[clusters];
    answer_value  = new[clusters];
    owned         = new[clusters];
    quota         = new[clusters];
    cap           = new[clusters];
    staged_quota  = new[clusters];
    staged_cap    = new[clusters];
    grants        = 0;
    foreach (refusals[i]) refusals[i] = 0;
    duplicates       = 0;
    commits_accepted = 0;
    commits_rejected = 0;
    reset();
  endfunction

  // Fabric reset: everything but the fuses
  function void reset();
    foreach (state[r]) begin
      state[r]       = RECORD_FREE;
      shadow[r]      = '0;
      shadow_mask[r] = '1;
      target[r]      = '0;
      owner[r]       = 0;
      boot_class[r]  = BOOT_FREE;
      boot_ecc[r]    = ECC_CLEAN;
    end
    for (int c = 0; c < clusters; c++) begin
      last_tag[c]     = 8'hFF;
      answer_valid[c] = 1'b0;
      answer_grant[c] = 1'b0;
      answer_value[c] = '0;
      owned[c]        = 0;
      quota[c]        = 0;
      cap[c]          = 0;
      staged_quota[c] = 0;
      staged_cap[c]   = 0;
    end
    boot_done       = 1'b0;
    settings_reject = 1'b0;
    reserve_broken  = 1'b0;
    protocol_error  = 1'b0;
    fuse_no_spare   = 1'b0;
    stale_count     = 0;
    programmed      = 0;
    verify_failures = 0;
    retried         = 0;
    fuse_controls_reset();
    error_raises = 0;
    error_causes = 0;
    done_raises  = 0;
    boot_msgs.delete();
  endfunction

  // ==========================================================================
  // SEC-DED code
  // ==========================================================================

  // Hamming position of data bit j: the j-th number from 3 up that is not a power of two
  static function int unsigned position(int unsigned data_bit);
    int unsigned count;
    count = 0;
    for (int unsigned p = 3; p < 32; p++) begin
      if ((p & (p - 1)) == 0) continue;
      if (count == data_bit) return p;
      count++;
    end
    return 0;
  endfunction

  static function logic [31:0] encode(logic [RecordDataWidth-1:0] data);
    logic [31:0] word;
    word = {6'b0, data};
    for (int i = 0; i < 5; i++) begin
      logic parity;
      parity = 1'b0;
      for (int j = 0; j < RecordDataWidth; j++) begin
        if (((position(j) >> i) & 1) == 1) parity ^= data[j];
      end
      word[RecordDataWidth+i] = parity;
    end
    word[31] = ^word[30:0];
    return word;
  endfunction

  static function alloc_ecc_e decode(logic [31:0] raw, output logic [31:0] fixed);
    int unsigned syndrome;
    logic        parity;
    syndrome = 0;
    for (int j = 0; j < RecordDataWidth; j++) begin
      if (raw[j]) syndrome ^= position(j);
    end
    for (int i = 0; i < 5; i++) begin
      if (raw[RecordDataWidth+i]) syndrome ^= (1 << i);
    end
    parity = ^raw;
    fixed  = raw;
    if (syndrome == 0 && !parity) return ECC_CLEAN;
    if (!parity) return ECC_UNCORRECTABLE;
    if (syndrome == 0) begin
      fixed[31] = !raw[31];
    end else if ((syndrome & (syndrome - 1)) == 0) begin
      for (int i = 0; i < 5; i++)
      if (syndrome == (1 << i)) fixed[RecordDataWidth+i] = !raw[RecordDataWidth+i];
    end else begin
      for (int j = 0; j < RecordDataWidth; j++) if (position(j) == syndrome) fixed[j] = !raw[j];
    end
    return ECC_CORRECTED;
  endfunction

  // Record as programmed for an owner and repair
  static function logic [31:0] make_record(int unsigned cluster, logic [RepairWidth-1:0] repair);
    return encode({1'b0, 3'b111, 4'(cluster), repair});
  endfunction

  // Boot rows 1 to 4 of one raw record; the ceiling row needs the other records
  function alloc_boot_class_e classify_alone(logic [31:0] raw, output logic [31:0] fixed,
                                             output alloc_ecc_e ecc);
    fuse_record_t record;
    fixed = raw;
    ecc   = ECC_CLEAN;
    if (raw == '0) return BOOT_FREE;
    if ((int'(raw[AllocMarkerLow]) + int'(raw[AllocMarkerLow+1]) + int'(raw[AllocMarkerLow+2])) < 2)
      return BOOT_LOST_MARKERS;
    ecc = decode(raw, fixed);
    if (ecc == ECC_UNCORRECTABLE) return BOOT_LOST_UNCORRECTABLE;
    record = fuse_record_t'(fixed);
    if (record.valid != 3'b111 || record.zero || 32'(record.owner) >= clusters ||
        32'(record.repair.sram) >= srams)
      return BOOT_LOST_FIELDS;
    return BOOT_OWNED;
  endfunction

  // ==========================================================================
  // Boot read and distribution
  // ==========================================================================

  function void boot(logic [31:0] raw[]);
    int unsigned held[];
    held = new[clusters];
    foreach (held[c]) held[c] = 0;
    boot_msgs.delete();
    for (int r = 0; r < records; r++) begin
      logic              [31:0] fixed;
      alloc_ecc_e               ecc;
      alloc_boot_class_e        kind;
      fuse_record_t             record;
      kind   = classify_alone(raw[r], fixed, ecc);
      record = fuse_record_t'(fixed);
      if (kind == BOOT_OWNED && held[record.owner] >= RecordCeiling) kind = BOOT_LOST_CEILING;
      boot_class[r]  = kind;
      boot_ecc[r]    = ecc;
      shadow_mask[r] = '1;
      case (kind)
        BOOT_FREE: begin
          state[r]  = RECORD_FREE;
          shadow[r] = '0;
        end
        BOOT_OWNED: begin
          state[r]  = RECORD_OWNED;
          shadow[r] = fixed;
          owner[r]  = record.owner;
          held[record.owner]++;
        end
        default: begin
          state[r]  = RECORD_LOST;
          shadow[r] = raw[r];
        end
      endcase
    end
    foreach (held[c]) owned[c] = held[c];

    for (int r = 0; r < records; r++) begin
      if (state[r] == RECORD_OWNED) begin
        spare_grant_fields_t fields;
        fields         = '0;
        fields.record  = RecordWidth'(r);
        fields.cluster = ClusterWidth'(owner[r]);
        fields.repair  = repair_t'(shadow[r][RepairWidth-1:0]);
        boot_msgs.push_back('{MSG_BOOT_RECORD, ClusterWidth'(owner[r]), 8'h00, fields});
      end
    end
    for (int c = 0; c < clusters; c++) begin
      boot_end_fields_t fields;
      fields         = '0;
      fields.count   = RecordWidth'(held[c]);
      fields.cluster = ClusterWidth'(c);
      boot_msgs.push_back('{MSG_BOOT_END, ClusterWidth'(c), 8'h00, fields});
    end
  endfunction

  // ==========================================================================
  // Accounting
  // ==========================================================================

  function int unsigned count_state(record_state_e which);
    int unsigned count;
    count = 0;
    foreach (state[r]) if (state[r] == which) count++;
    return count;
  endfunction

  function int unsigned free_count();
    return count_state(RECORD_FREE);
  endfunction

  function int unsigned lost_count();
    return count_state(RECORD_LOST);
  endfunction

  function int unsigned waiting_count();
    return count_state(RECORD_PENDING);
  endfunction

  function int unsigned unused_quota();
    int unsigned total;
    total = 0;
    for (int c = 0; c < clusters; c++) if (quota[c] > owned[c]) total += quota[c] - owned[c];
    return total;
  endfunction

  function int lowest_free();
    foreach (state[r]) if (state[r] == RECORD_FREE) return r;
    return -1;
  endfunction

  function int unsigned cluster_of_endpoint(endpoint_t endpoint);
    return int'(endpoint.y) * mesh_x + int'(endpoint.x);
  endfunction

  function endpoint_t cluster_endpoint(int unsigned cluster);
    endpoint_t endpoint;
    endpoint.x    = CoordWidth'(cluster % mesh_x);
    endpoint.y    = CoordWidth'(cluster / mesh_x);
    endpoint.port = EP_CLUSTER;
    return endpoint;
  endfunction

  function void set_reserve_broken();
    if (!reserve_broken) error_raises++;
    reserve_broken = 1'b1;
    error_causes++;
  endfunction

  function void set_fuse_no_spare();
    if (!fuse_no_spare) error_raises++;
    fuse_no_spare = 1'b1;
    error_causes++;
  endfunction

  // Record taken for an owner and repair
  function void take(int unsigned record, int unsigned cluster, logic [RepairWidth-1:0] repair);
    state[record]       = RECORD_PENDING;
    owner[record]       = cluster;
    target[record]      = make_record(cluster, repair);
    shadow[record]      = {10'b0, 4'(cluster), repair};
    shadow_mask[record] = 32'h003F_FFFF;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  function alloc_msg_t grant_msg(int unsigned cluster, logic [TagWidth-1:0] tag,
                                 int unsigned record, logic [RepairWidth-1:0] repair);
    spare_grant_fields_t fields;
    fields         = '0;
    fields.record  = RecordWidth'(record);
    fields.cluster = ClusterWidth'(cluster);
    fields.repair  = repair_t'(repair);
    return '{MSG_SPARE_GRANT, ClusterWidth'(cluster), tag, fields};
  endfunction

  function alloc_msg_t refuse_msg(int unsigned cluster, logic [TagWidth-1:0] tag,
                                  refuse_reason_e reason, logic [RepairWidth-1:0] repair);
    spare_refuse_fields_t fields;
    fields         = '0;
    fields.reason  = reason;
    fields.cluster = ClusterWidth'(cluster);
    fields.repair  = repair_t'(repair);
    return '{MSG_SPARE_REFUSE, ClusterWidth'(cluster), tag, fields};
  endfunction

  // One REQ packet in the order the allocator took it. length_flits is the
  // number of flits the packet had on the stream.
  function alloc_class_e request(logic [PayloadWidth-1:0] payload, int unsigned length_flits,
                                 output alloc_msg_t answer);
    head_t                            head;
    spare_req_fields_t                fields;
    int unsigned                      c;
    logic              [TagWidth-1:0] t;

    head   = head_t'(payload);
    fields = spare_req_fields_t'(head.fields);
    answer = '0;
    c      = cluster_of_endpoint(head.src);

    if (head.mtype != MSG_SPARE_REQ || head.len != 4'd1 || length_flits != 1 ||
        32'(fields.cluster) != c || c >= clusters) begin
      protocol_error = 1'b1;
      return ALLOC_MALFORMED;
    end

    t = head.tag;
    if (t == last_tag[c] + 8'd1) begin
      decide(c, t, fields.repair, answer);
      return ALLOC_ANSWER;
    end
    if (t == last_tag[c] && answer_valid[c]) begin
      duplicates++;
      if (answer_grant[c]) answer = grant_msg(c, t, answer_value[c], fields.repair);
      else answer = refuse_msg(c, t, refuse_reason_e'(answer_value[c][2:0]), fields.repair);
      return ALLOC_ANSWER;
    end
    if (stale_count < AllocSaturate) stale_count++;
    return ALLOC_STALE;
  endfunction

  // Grant rule, in its order
  function void decide(int unsigned c, logic [TagWidth-1:0] t, logic [RepairWidth-1:0] repair,
                       output alloc_msg_t answer);
    int             record;
    bit             grant;
    refuse_reason_e reason;

    grant  = 1'b0;
    reason = REFUSE_CEILING;
    record = -1;
    if (owned[c] < quota[c]) begin
      grant = 1'b1;
    end else if (owned[c] >= RecordCeiling) begin
      reason = REFUSE_CEILING;
    end else if (owned[c] >= quota[c] + cap[c]) begin
      reason = REFUSE_CAP;
    end else if (free_count() <= unused_quota()) begin
      reason = REFUSE_POOL;
    end else begin
      grant = 1'b1;
    end

    if (grant) begin
      record = lowest_free();
      if (record < 0) begin
        grant  = 1'b0;
        reason = REFUSE_NO_RECORD;
        set_reserve_broken();
      end
    end

    last_tag[c]     = t;
    answer_valid[c] = 1'b1;
    answer_grant[c] = grant;
    if (grant) begin
      take(record, c, repair);
      owned[c]++;
      grants++;
      answer_value[c] = 7'(record);
      answer          = grant_msg(c, t, record, repair);
    end else begin
      refusals[reason]++;
      answer_value[c] = 7'(reason);
      answer          = refuse_msg(c, t, reason, repair);
    end
  endfunction

  // ==========================================================================
  // Settings and status
  // ==========================================================================

  function void write_setting(int unsigned cluster, logic [31:0] value);
    alloc_setting_t setting;
    setting               = alloc_setting_t'(value);
    staged_quota[cluster] = setting.quota;
    staged_cap[cluster]   = setting.cap;
  endfunction

  // Outcome of a commit; the allocator applies it once the pipeline is empty
  function bit commit();
    int unsigned sum;
    bit          ok;
    ok  = boot_done;
    sum = 0;
    for (int c = 0; c < clusters; c++) begin
      if (staged_quota[c] > RecordCeiling) ok = 1'b0;
      sum += (staged_quota[c] > owned[c]) ? staged_quota[c] : owned[c];
    end
    if (sum > records - lost_count()) ok = 1'b0;
    if (ok) begin
      for (int c = 0; c < clusters; c++) begin
        quota[c] = staged_quota[c];
        cap[c]   = staged_cap[c];
      end
      commits_accepted++;
    end else begin
      settings_reject = 1'b1;
      commits_rejected++;
    end
    return ok;
  endfunction

  function void clear_sticky();
    settings_reject = 1'b0;
    reserve_broken  = 1'b0;
    protocol_error  = 1'b0;
    fuse_no_spare   = 1'b0;
    commit_refused  = 1'b0;
  endfunction

  // ==========================================================================
  // Fuse controls and the fuse commit
  // ==========================================================================

  function void fuse_controls_reset();
    program_on_grant  = 1'b0;
    retry_limit       = 0;
    read_strobe       = FuseReadStrobeMax;
    program_pulse     = FusePulseMax;
    recovery          = FuseRecoveryMax;
    commit_active     = 1'b0;
    commit_refused    = 1'b0;
    result_programmed = 0;
    result_retried    = 0;
    result_relocated  = 0;
  endfunction

  function void write_fuse_ctrl(logic [31:0] value);
    alloc_fuse_ctrl_t control;
    control          = alloc_fuse_ctrl_t'(value);
    program_on_grant = control.program_on_grant;
    retry_limit      = control.retry_limit;
  endfunction

  // Outcome of a timing write: refused during a commit and for zero or too small values
  function bit write_timing(logic [31:0] value);
    alloc_fuse_timing_t timing;
    timing = alloc_fuse_timing_t'(value);
    if (commit_active || timing.read_strobe == 0 || timing.program_pulse == 0 ||
        timing.recovery < FuseRecoveryFloor)
      return 1'b0;
    read_strobe   = timing.read_strobe;
    program_pulse = timing.program_pulse;
    recovery      = timing.recovery;
    return 1'b1;
  endfunction

  // Outcome of a write of ALLOC_FUSE_COMMIT with bit 0 set
  function bit fuse_commit();
    if (!boot_done || commit_active) begin
      commit_refused = 1'b1;
      return 1'b0;
    end
    commit_active     = 1'b1;
    result_programmed = 0;
    result_retried    = 0;
    result_relocated  = 0;
    return 1'b1;
  endfunction

  // Whether pulses at the current timing meet the macro's minimum times
  function bit pulses_good();
    return program_pulse >= FusePulseMin && recovery >= FuseRecoveryMin;
  endfunction

  static function int unsigned saturate(int unsigned count);
    return (count < AllocSaturate) ? count + 1 : count;
  endfunction

  // ==========================================================================
  // Fuse programming
  // ==========================================================================

  // Expected operations of one record's programming, applied to the image:
  // data pulses, read-back rounds, marker pulses and marker rounds, then the
  // boot read's judgement of the last record read
  function bit program_record(hw_ref_fuse_image image, int unsigned record,
                              ref alloc_fuse_op_t ops[$], output bit took_round,
                              output logic [31:0] seen);
    logic              [31:0] want;
    logic              [31:0] missing;
    logic              [31:0] fixed;
    alloc_ecc_e               ecc;
    alloc_boot_class_e        kind;
    int unsigned              rounds;
    int unsigned              limit;
    bit                       good;
    bit                       data_done;

    want       = target[record];
    limit      = retry_limit;
    good       = pulses_good();
    rounds     = 0;
    took_round = 1'b0;
    data_done  = 1'b0;

    missing    = want & ~AllocMarkerMask;
    forever begin
      for (int b = 0; b < 32; b++) begin
        if (missing[b]) begin
          image.pulse(record, b, good);
          ops.push_back('{1'b1, RecordWidth'(record), 5'(b)});
        end
      end
      ops.push_back('{1'b0, RecordWidth'(record), 5'd0});
      seen = image.read(record);
      if ((seen & ~want & ~AllocMarkerMask) != 0) break;
      missing = want & ~seen & ~AllocMarkerMask;
      if (missing == 0) begin
        data_done = 1'b1;
        break;
      end
      if (rounds >= limit) break;
      rounds++;
    end

    if (data_done) begin
      missing = AllocMarkerMask;
      forever begin
        for (int b = AllocMarkerLow; b < AllocMarkerLow + 3; b++) begin
          if (missing[b]) begin
            image.pulse(record, b, good);
            ops.push_back('{1'b1, RecordWidth'(record), 5'(b)});
          end
        end
        ops.push_back('{1'b0, RecordWidth'(record), 5'd0});
        seen    = image.read(record);
        missing = AllocMarkerMask & ~seen;
        if (missing == 0 || rounds >= limit) break;
        rounds++;
      end
    end

    took_round = rounds != 0;
    kind       = classify_alone(seen, fixed, ecc);
    return kind == BOOT_OWNED && fixed[RecordDataWidth-1:0] == want[RecordDataWidth-1:0];
  endfunction

  // Program every waiting record, lowest first, with relocation after a
  // failure. Records are programmed only with program on grant set or a fuse
  // commit running, and a commit ends here. Valid when no request meets the
  // programming.
  function void program_all(hw_ref_fuse_image image, ref alloc_fuse_op_t ops[$]);
    bit any;
    any = 1'b0;
    if (!program_on_grant && !commit_active) return;
    forever begin
      int          record;
      bit          took_round;
      bit          ok;
      logic [31:0] seen;
      record = -1;
      foreach (state[r]) begin
        if (state[r] == RECORD_PENDING) begin
          record = r;
          break;
        end
      end
      if (record < 0) break;
      any = 1'b1;
      ok  = program_record(image, record, ops, took_round, seen);
      if (took_round) begin
        retried = saturate(retried);
        if (commit_active) result_retried = saturate(result_retried);
      end
      if (ok) begin
        state[record] = RECORD_OWNED;
        programmed    = saturate(programmed);
        if (commit_active) result_programmed = saturate(result_programmed);
      end else begin
        int spare;
        state[record]       = RECORD_LOST;
        shadow[record]      = seen;
        shadow_mask[record] = '1;
        verify_failures     = saturate(verify_failures);
        if (commit_active) result_relocated = saturate(result_relocated);
        spare = lowest_free();
        if (spare >= 0) begin
          state[spare]       = RECORD_PENDING;
          owner[spare]       = owner[record];
          target[spare]      = target[record];
          shadow[spare]      = {10'b0, target[record][21:0]};
          shadow_mask[spare] = 32'h003F_FFFF;
        end else begin
          set_fuse_no_spare();
        end
        if (free_count() < unused_quota()) set_reserve_broken();
      end
    end
    if (commit_active) begin
      commit_active = 1'b0;
      done_raises++;
    end else if (any) begin
      done_raises++;
    end
  endfunction

  // ==========================================================================
  // Register values
  // ==========================================================================

  function logic [31:0] status_word(bit fuse_busy = 1'b0, bit commit_pending = 1'b0);
    alloc_status_t status;
    status                     = '0;
    status.fuse_commit_active  = commit_active;
    status.fuse_commit_refused = commit_refused;
    status.boot_done           = boot_done;
    status.settings_reject     = settings_reject;
    status.reserve_broken      = reserve_broken;
    status.protocol_error      = protocol_error;
    status.fuse_no_spare       = fuse_no_spare;
    status.fuse_busy           = fuse_busy;
    status.commit_pending      = commit_pending;
    return status;
  endfunction

  function logic [31:0] counts_word();
    return {8'(waiting_count()), 8'(stale_count), 8'(lost_count()), 8'(free_count())};
  endfunction

  function logic [31:0] fuse_word();
    return {8'h0, 8'(retried), 8'(verify_failures), 8'(programmed)};
  endfunction

  function logic [31:0] fuse_ctrl_word();
    alloc_fuse_ctrl_t control;
    control                  = '0;
    control.program_on_grant = program_on_grant;
    control.retry_limit      = FuseRetryWidth'(retry_limit);
    return control;
  endfunction

  function logic [31:0] timing_word();
    alloc_fuse_timing_t timing;
    timing               = '0;
    timing.read_strobe   = FuseStrobeWidth'(read_strobe);
    timing.program_pulse = FusePulseWidth'(program_pulse);
    timing.recovery      = FuseRecoveryWidth'(recovery);
    return timing;
  endfunction

  function logic [31:0] result_word();
    alloc_fuse_result_t result;
    result            = '0;
    result.programmed = 8'(result_programmed);
    result.retried    = 8'(result_retried);
    result.relocated  = 8'(result_relocated);
    return result;
  endfunction

  function logic [31:0] setting_word(int unsigned cluster);
    alloc_setting_t setting;
    setting       = '0;
    setting.quota = OwnedWidth'(staged_quota[cluster]);
    setting.cap   = OwnedWidth'(staged_cap[cluster]);
    return setting;
  endfunction

  function logic [31:0] active_word(int unsigned cluster);
    alloc_active_t active;
    active       = '0;
    active.quota = OwnedWidth'(quota[cluster]);
    active.cap   = OwnedWidth'(cap[cluster]);
    active.owned = OwnedWidth'(owned[cluster]);
    return active;
  endfunction

  function logic [31:0] state_word(int unsigned group);
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < 16; i++) begin
      if (16 * group + i < records) word[2*i+:2] = state[16*group+i];
    end
    return word;
  endfunction

  // Expected RSP head payload of a message
  function logic [PayloadWidth-1:0] head_payload(alloc_msg_t message);
    head_t head;
    head.dst     = cluster_endpoint(message.cluster);
    head.src     = '{x: '0, y: '0, port: EP_ALLOC};
    head.mtype   = message.mtype;
    head.len     = 4'd1;
    head.tag     = message.tag;
    head.la_port = PORT_LOCAL;
    head.fields  = message.fields;
    return head;
  endfunction

  // SPARE_REQ head payload
  function logic [PayloadWidth-1:0] req_payload(int unsigned cluster, logic [TagWidth-1:0] tag,
                                                logic [RepairWidth-1:0] repair);
    head_t             head;
    spare_req_fields_t fields;
    fields         = '0;
    fields.cluster = ClusterWidth'(cluster);
    fields.repair  = repair_t'(repair);
    head.dst       = '{x: '0, y: '0, port: EP_ALLOC};
    head.src       = cluster_endpoint(cluster);
    head.mtype     = MSG_SPARE_REQ;
    head.len       = 4'd1;
    head.tag       = tag;
    head.la_port   = PORT_LOCAL;
    head.fields    = fields;
    return head;
  endfunction

endclass
