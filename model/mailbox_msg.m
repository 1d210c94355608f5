-- ============================================================================
-- mailbox_msg.m  Spare-request mailbox, message-level model
-- ============================================================================

const
  CLUSTERS      : 4;
  RECORDS       : 7;
  CEILING       : 3;
  REQUESTS      : 2;
  RETRY_LIMIT   : 1;
  BUSY_CLUSTERS : 2;
  TAG_MODULUS   : 4;
  RESET_TAG     : 3;
  RSP_SLOTS     : 4;
  CONFIGS       : 3;

  -- Rule switches. The protocol of the specification has all four true. Each
  -- one set false gives the simpler rule that a counterexample ruled out.
  COUNT_BOOT_RECORDS : true;
  MATCH_TAG          : true;
  STORE_ANSWER       : true;
  POOL_KEEPS_RESERVE : true;

type
  cluster_t   : 0..CLUSTERS-1;
  record_t    : 0..RECORDS-1;
  rec_count_t : 0..RECORDS;
  owned_t     : 0..CEILING;
  request_t   : 0..REQUESTS-1;
  made_t      : 0..REQUESTS;
  retry_t     : 0..RETRY_LIMIT;
  copies_t    : 0..RETRY_LIMIT+1;
  tag_t       : 0..TAG_MODULUS-1;
  slot_t      : 0..RSP_SLOTS-1;
  config_t    : 0..CONFIGS-1;

  record_state_t : enum { REC_FREE, REC_OWNED, REC_LOST };
  reason_t       : enum { CEILING_HIT, CAP_HIT, POOL_HELD, NO_RECORD };
  message_kind_t : enum { SPARE_GRANT, SPARE_REFUSE, BOOT_RECORD, BOOT_END };
  alloc_phase_t  : enum { READ_FUSES, SEND_MARKERS, SERVE };
  lrc_state_t    : enum { LRC_BOOT, LRC_IDLE, LRC_WAIT, LRC_DONE };
  settings_t     : enum { SETTINGS_INITIAL, SETTINGS_ACCEPTED, SETTINGS_REJECTED };

  rsp_message_t : record
    kind   : message_kind_t;
    tag    : tag_t;
    rec    : record_t;
    reason : reason_t;
    repair : request_t;
    count  : rec_count_t;
  end;

var
  -- allocator
  phase         : alloc_phase_t;
  marker_next   : cluster_t;
  record_state  : array [record_t] of record_state_t;
  record_owner  : array [record_t] of cluster_t;
  record_repair : array [record_t] of request_t;
  owned         : array [cluster_t] of owned_t;
  quota         : array [cluster_t] of owned_t;
  cap           : owned_t;
  last_tag      : array [cluster_t] of tag_t;
  answer_valid  : array [cluster_t] of boolean;
  answer_grant  : array [cluster_t] of boolean;
  answer_record : array [cluster_t] of record_t;
  answer_reason : array [cluster_t] of reason_t;
  settings      : settings_t;

  -- local repair caches
  lrc_state    : array [cluster_t] of lrc_state_t;
  lrc_made     : array [cluster_t] of made_t;
  lrc_retries  : array [cluster_t] of retry_t;
  lrc_holds    : array [cluster_t] of array [record_t] of boolean;
  boot_loaded  : array [cluster_t] of rec_count_t;
  boot_marker  : array [cluster_t] of boolean;
  boot_expect  : array [cluster_t] of rec_count_t;

  -- networks
  req_copies : array [cluster_t] of array [request_t] of copies_t;
  rsp        : array [cluster_t] of array [slot_t] of rsp_message_t;

-- ----------------------------------------------------------------------------
-- Functions
-- ----------------------------------------------------------------------------

function tag_of(k : request_t) : tag_t;
begin
  return (RESET_TAG + 1 + k) % TAG_MODULUS;
end;

-- Clusters 0 and 1 make two requests and may retry. Clusters 2 and 3 make one
-- request each without retry, which keeps four clusters on the accounting.
function requests_of(c : cluster_t) : made_t;
begin
  if c < BUSY_CLUSTERS then return REQUESTS; else return 1; end;
end;

function retry_limit_of(c : cluster_t) : retry_t;
begin
  if c < BUSY_CLUSTERS then return RETRY_LIMIT; else return 0; end;
end;

function free_records() : rec_count_t;
var n : rec_count_t;
begin
  n := 0;
  for r : record_t do
    if record_state[r] = REC_FREE then n := n + 1; end;
  end;
  return n;
end;

function usable_records() : rec_count_t;
var n : rec_count_t;
begin
  n := 0;
  for r : record_t do
    if record_state[r] != REC_LOST then n := n + 1; end;
  end;
  return n;
end;

function unused_quota() : 0..CLUSTERS*CEILING;
var n : 0..CLUSTERS*CEILING;
begin
  n := 0;
  for c : cluster_t do
    if owned[c] < quota[c] then n := n + quota[c] - owned[c]; end;
  end;
  return n;
end;

function records_of(c : cluster_t) : rec_count_t;
var n : rec_count_t;
begin
  n := 0;
  for r : record_t do
    if record_state[r] = REC_OWNED & record_owner[r] = c then n := n + 1; end;
  end;
  return n;
end;

function held_by(c : cluster_t) : rec_count_t;
var n : rec_count_t;
begin
  n := 0;
  for r : record_t do
    if lrc_holds[c][r] then n := n + 1; end;
  end;
  return n;
end;

function rsp_used(c : cluster_t) : 0..RSP_SLOTS;
var n : 0..RSP_SLOTS;
begin
  n := 0;
  for s : slot_t do
    if !isundefined(rsp[c][s].kind) then n := n + 1; end;
  end;
  return n;
end;

function network_empty() : boolean;
begin
  for c : cluster_t do
    if rsp_used(c) != 0 then return false; end;
    for k : request_t do
      if req_copies[c][k] != 0 then return false; end;
    end;
  end;
  return true;
end;

function answers_in_flight(c : cluster_t; t : tag_t) : 0..RSP_SLOTS;
var n : 0..RSP_SLOTS;
begin
  n := 0;
  for s : slot_t do
    if !isundefined(rsp[c][s].kind) then
      if (rsp[c][s].kind = SPARE_GRANT | rsp[c][s].kind = SPARE_REFUSE)
         & rsp[c][s].tag = t then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function refusals_in_flight(reason : reason_t) : boolean;
begin
  for c : cluster_t do
    for s : slot_t do
      if !isundefined(rsp[c][s].kind) then
        if rsp[c][s].kind = SPARE_REFUSE & rsp[c][s].reason = reason then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- Messages are kept in arrival order and taken from any slot, so any message
-- may overtake any other on the same network.
procedure send_rsp(c : cluster_t; m : rsp_message_t);
var placed : boolean;
begin
  placed := false;
  for s : slot_t do
    if !placed & isundefined(rsp[c][s].kind) then
      rsp[c][s] := m;
      placed := true;
    end;
  end;
  assert placed "RSP model capacity exceeded";
end;

procedure take_rsp(c : cluster_t; s : slot_t);
begin
  for i : slot_t do
    if i >= s & i < RSP_SLOTS-1 then
      rsp[c][i] := rsp[c][i+1];
    end;
  end;
  undefine rsp[c][RSP_SLOTS-1];
end;

procedure send_answer(c : cluster_t; k : request_t);
var m : rsp_message_t;
begin
  undefine m;
  m.tag := last_tag[c];
  m.repair := k;
  if answer_grant[c] then
    m.kind := SPARE_GRANT;
    m.rec := answer_record[c];
  else
    m.kind := SPARE_REFUSE;
    m.reason := answer_reason[c];
  end;
  send_rsp(c, m);
end;

procedure finish_request(c : cluster_t);
begin
  lrc_made[c] := lrc_made[c] + 1;
  undefine lrc_retries[c];
  if lrc_made[c] = requests_of(c) then
    lrc_state[c] := LRC_DONE;
  else
    lrc_state[c] := LRC_IDLE;
  end;
end;

-- Grant rule of the specification, rows 1 to 5
procedure decide(c : cluster_t; k : request_t);
var found : boolean;
var pick  : record_t;
var grant : boolean;
var pool_open : boolean;
begin
  undefine pick;
  found := false;
  for r : record_t do
    if !found & record_state[r] = REC_FREE then
      found := true;
      pick := r;
    end;
  end;

  if POOL_KEEPS_RESERVE then
    pool_open := free_records() > unused_quota();
  else
    pool_open := free_records() > 0;
  end;

  grant := false;
  undefine answer_record[c];
  undefine answer_reason[c];
  if owned[c] < quota[c] then
    grant := true;
  elsif owned[c] >= CEILING then
    answer_reason[c] := CEILING_HIT;
  elsif owned[c] >= quota[c] + cap then
    answer_reason[c] := CAP_HIT;
  elsif !pool_open then
    answer_reason[c] := POOL_HELD;
  else
    grant := true;
  end;

  if grant & !found then
    grant := false;
    answer_reason[c] := NO_RECORD;
  end;

  if grant then
    assert record_state[pick] = REC_FREE "grant of a record that is not free";
    record_state[pick] := REC_OWNED;
    record_owner[pick] := c;
    record_repair[pick] := k;
    owned[c] := owned[c] + 1;
    answer_record[c] := pick;
  else
    assert owned[c] >= quota[c] "cluster refused inside its quota";
  end;
  answer_grant[c] := grant;
  answer_valid[c] := true;
end;

-- ----------------------------------------------------------------------------
-- Start states
-- ----------------------------------------------------------------------------

-- Configuration 0 boots with an over-quota owner, a lost record and the shared
-- pool open. In configuration 1 the quotas hold every usable record, so the
-- shared pool is exhausted from the start while every cluster has quota left.
-- In configuration 2 clusters 0 and 1 race for the last pool records and
-- cluster 0 can reach the ceiling.
ruleset start_config : config_t do
  startstate "boot"
    undefine record_owner;
    undefine record_repair;
    undefine answer_record;
    undefine answer_reason;
    undefine lrc_retries;
    undefine rsp;
    undefine boot_expect;
    undefine marker_next;

    for r : record_t do
      record_state[r] := REC_FREE;
    end;
    record_state[RECORDS-1] := REC_LOST;

    if start_config != 1 then
      record_state[0] := REC_OWNED;
      record_owner[0] := 0;
      record_repair[0] := 0;
      record_state[1] := REC_OWNED;
      record_owner[1] := 0;
      record_repair[1] := 0;
    end;

    if start_config = 0 then
      record_state[2] := REC_OWNED;
      record_owner[2] := 1;
      record_repair[2] := 0;
      for c : cluster_t do
        quota[c] := 1;
      end;
      cap := 1;
    elsif start_config = 1 then
      quota[0] := 1;
      quota[1] := 1;
      quota[2] := 2;
      quota[3] := 2;
      cap := 1;
    else
      quota[0] := 2;
      quota[1] := 0;
      quota[2] := 1;
      quota[3] := 1;
      cap := 2;
    end;

    for c : cluster_t do
      owned[c] := records_of(c);
      last_tag[c] := RESET_TAG;
      answer_valid[c] := false;
      answer_grant[c] := false;
      lrc_state[c] := LRC_BOOT;
      lrc_made[c] := 0;
      boot_loaded[c] := 0;
      boot_marker[c] := false;
      for r : record_t do
        lrc_holds[c][r] := false;
      end;
      for k : request_t do
        req_copies[c][k] := 0;
      end;
    end;
    phase := READ_FUSES;
    settings := SETTINGS_INITIAL;
  end;
end;

-- ----------------------------------------------------------------------------
-- Allocator
-- ----------------------------------------------------------------------------

rule "alloc sends boot records"
  phase = READ_FUSES
==>
var m : rsp_message_t;
begin
  for r : record_t do
    if record_state[r] = REC_OWNED then
      undefine m;
      m.kind := BOOT_RECORD;
      m.rec := r;
      send_rsp(record_owner[r], m);
    end;
  end;
  phase := SEND_MARKERS;
  marker_next := 0;
end;

rule "alloc sends boot marker"
  phase = SEND_MARKERS
==>
var m : rsp_message_t;
begin
  undefine m;
  m.kind := BOOT_END;
  m.count := records_of(marker_next);
  send_rsp(marker_next, m);
  if marker_next = CLUSTERS-1 then
    phase := SERVE;
    undefine marker_next;
  else
    marker_next := marker_next + 1;
  end;
end;

ruleset c : cluster_t; k : request_t do
  rule "alloc takes request"
    phase = SERVE & req_copies[c][k] > 0
  ==>
  var t : tag_t;
  begin
    req_copies[c][k] := req_copies[c][k] - 1;
    t := tag_of(k);
    if t = (last_tag[c] + 1) % TAG_MODULUS
       | (!STORE_ANSWER & t = last_tag[c]) then
      last_tag[c] := t;
      decide(c, k);
      send_answer(c, k);
    elsif t = last_tag[c] & answer_valid[c] then
      send_answer(c, k);
    end;
  end;
end;

-- Settings commit, once, raising the quota of cluster 3 to 2
rule "host commits settings"
  phase = SERVE & settings = SETTINGS_INITIAL
==>
var total : 0..CLUSTERS*RECORDS;
begin
  total := 0;
  for c : cluster_t do
    if c = CLUSTERS-1 then
      if owned[c] > 2 then total := total + owned[c]; else total := total + 2; end;
    else
      if owned[c] > quota[c] then total := total + owned[c]; else total := total + quota[c]; end;
    end;
  end;
  if total <= usable_records() then
    quota[CLUSTERS-1] := 2;
    settings := SETTINGS_ACCEPTED;
  else
    settings := SETTINGS_REJECTED;
  end;
end;

-- ----------------------------------------------------------------------------
-- Local repair caches
-- ----------------------------------------------------------------------------

ruleset c : cluster_t do
  rule "lrc sends request"
    lrc_state[c] = LRC_IDLE
  ==>
  begin
    req_copies[c][lrc_made[c]] := req_copies[c][lrc_made[c]] + 1;
    lrc_retries[c] := 0;
    lrc_state[c] := LRC_WAIT;
  end;

  -- The timer may expire at any time, which covers every timeout value.
  rule "lrc retries request"
    lrc_state[c] = LRC_WAIT & lrc_retries[c] < retry_limit_of(c)
  ==>
  begin
    req_copies[c][lrc_made[c]] := req_copies[c][lrc_made[c]] + 1;
    lrc_retries[c] := lrc_retries[c] + 1;
  end;
end;

ruleset c : cluster_t; s : slot_t do
  rule "lrc takes message"
    !isundefined(rsp[c][s].kind)
  ==>
  var m : rsp_message_t;
  begin
    m := rsp[c][s];
    take_rsp(c, s);

    if lrc_state[c] = LRC_BOOT then
      if m.kind = BOOT_RECORD then
        assert record_state[m.rec] = REC_OWNED & record_owner[m.rec] = c
          "boot record not owned by the cluster";
        assert !lrc_holds[c][m.rec] "boot record loaded twice";
        lrc_holds[c][m.rec] := true;
        boot_loaded[c] := boot_loaded[c] + 1;
      elsif m.kind = BOOT_END then
        assert !boot_marker[c] "second boot marker";
        boot_marker[c] := true;
        boot_expect[c] := m.count;
      else
        error "answer received during boot";
      end;
      if boot_marker[c] then
        assert boot_loaded[c] <= boot_expect[c] "more boot records than counted";
        if boot_loaded[c] = boot_expect[c] | !COUNT_BOOT_RECORDS then
          lrc_state[c] := LRC_IDLE;
          boot_marker[c] := false;
          boot_loaded[c] := 0;
          undefine boot_expect[c];
        end;
      end;
    else
      if m.kind = BOOT_RECORD | m.kind = BOOT_END then
        error "boot message received after boot";
      end;
      if lrc_state[c] = LRC_WAIT
         & (m.tag = tag_of(lrc_made[c]) | !MATCH_TAG) then
        assert m.repair = lrc_made[c] "answer accepted for another request";
        if m.kind = SPARE_GRANT then
          assert record_state[m.rec] = REC_OWNED & record_owner[m.rec] = c
            "granted record not owned by the cluster";
          assert record_repair[m.rec] = m.repair "granted record holds another repair";
          assert !lrc_holds[c][m.rec] "record granted twice";
          lrc_holds[c][m.rec] := true;
        end;
        finish_request(c);
      end;
    end;
  end;
end;

rule "quiescent"
  phase = SERVE & network_empty()
  & forall c : cluster_t do lrc_state[c] = LRC_DONE endforall
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function holders(r : record_t) : 0..CLUSTERS;
var n : 0..CLUSTERS;
begin
  n := 0;
  for c : cluster_t do
    if lrc_holds[c][r] then n := n + 1; end;
  end;
  return n;
end;

invariant "record held by at most one cluster"
  forall r : record_t do holders(r) <= 1 endforall;

invariant "held record owned by the cluster"
  forall c : cluster_t do
    forall r : record_t do
      lrc_holds[c][r] -> (record_state[r] = REC_OWNED & record_owner[r] = c)
    endforall
  endforall;

invariant "owned count matches the records"
  forall c : cluster_t do owned[c] = records_of(c) endforall;

invariant "reservation backed"
  free_records() >= unused_quota();

-- After boot each owned record is in the cache, or is the grant of the
-- request that the cache is still waiting for.
invariant "every grant reaches its cache once"
  forall c : cluster_t do
    lrc_state[c] != LRC_BOOT ->
      owned[c] = held_by(c)
        + ((lrc_state[c] = LRC_WAIT & last_tag[c] = tag_of(lrc_made[c])
            & answer_valid[c] & answer_grant[c]) ? 1 : 0)
  endforall;

liveness "every request answered"
  forall c : cluster_t do lrc_state[c] = LRC_DONE endforall;

cover "retry crosses its own late answer"
  exists c : cluster_t do
    lrc_state[c] = LRC_WAIT & answers_in_flight(c, tag_of(lrc_made[c])) >= 2
  endexists;

cover "answer in flight while a retry is in flight"
  exists c : cluster_t do
    lrc_state[c] = LRC_WAIT & answers_in_flight(c, tag_of(lrc_made[c])) >= 1
    & req_copies[c][lrc_made[c]] >= 1
  endexists;

cover "pool exhausted while every cluster has quota left, grant made"
  free_records() = unused_quota()
  & (forall c : cluster_t do owned[c] < quota[c] endforall)
  & (exists c : cluster_t do owned[c] > 0 endexists);

cover "pool refusal"    refusals_in_flight(POOL_HELD);
cover "cap refusal"     refusals_in_flight(CAP_HIT);
cover "ceiling refusal" refusals_in_flight(CEILING_HIT);

cover "boot marker overtakes a record"
  exists c : cluster_t do
    lrc_state[c] = LRC_BOOT & boot_marker[c] & boot_loaded[c] < boot_expect[c]
  endexists;

cover "request waits for boot distribution"
  phase = SEND_MARKERS
  & exists c : cluster_t do req_copies[c][0] > 0 endexists;

cover "settings accepted" settings = SETTINGS_ACCEPTED;
cover "settings rejected" settings = SETTINGS_REJECTED;
