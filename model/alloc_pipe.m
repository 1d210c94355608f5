-- ============================================================================
-- alloc_pipe.m  Allocator request pipeline, cycle by cycle
-- ============================================================================

const
  CLUSTERS     : 3;
  RECORDS      : 3;
  CEILING      : 2;
  REQUESTS     : 2;
  RETRY_LIMIT  : 1;
  TAG_MODULUS  : 4;
  RESET_TAG    : 3;
  QUEUE_DEPTH  : 2;

  -- Hazard switch. The pipeline of the specification holds S1 while S2 or S3
  -- holds a request of the same cluster. Set false, the model shows why.
  STALL_SAME_CLUSTER : true;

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
  unused_t    : 0..CLUSTERS*CEILING;
  queue_count_t : 0..QUEUE_DEPTH;
  queue_index_t : 0..QUEUE_DEPTH-1;
  arrival_t   : 0..CLUSTERS;

  reason_t    : enum { CEILING_HIT, CAP_HIT, POOL_HELD, NO_RECORD };
  class_t     : enum { CLASS_NEW, CLASS_DUPLICATE };
  lrc_state_t : enum { LRC_IDLE, LRC_WAIT, LRC_DONE };

  answer_t : record
    grant  : boolean;
    rec    : record_t;
    reason : reason_t;
  end;

  stage_t : record
    valid       : boolean;
    cluster     : cluster_t;
    request     : request_t;
    class       : class_t;
    reserve     : boolean;
    ceiling_hit : boolean;
    cap_hit     : boolean;
    answer      : answer_t;
  end;

  rsp_entry_t : record
    cluster : cluster_t;
    tag     : tag_t;
    request : request_t;
    answer  : answer_t;
  end;

var
  -- per-cluster table, read in S1 and written in S3
  last_tag     : array [cluster_t] of tag_t;
  answer_valid : array [cluster_t] of boolean;
  stored       : array [cluster_t] of answer_t;
  owned        : array [cluster_t] of owned_t;
  quota        : array [cluster_t] of owned_t;
  cap          : owned_t;

  -- allocation state, read and written in S2
  record_free  : array [record_t] of boolean;
  free_count   : rec_count_t;
  unused_total : unused_t;

  -- record shadow, written in S3
  record_owner  : array [record_t] of cluster_t;
  record_repair : array [record_t] of request_t;

  s1 : stage_t;
  s2 : stage_t;
  s3 : stage_t;

  queue       : array [queue_index_t] of rsp_entry_t;
  queue_count : queue_count_t;

  -- local repair caches and the REQ network
  lrc_state   : array [cluster_t] of lrc_state_t;
  lrc_made    : array [cluster_t] of made_t;
  lrc_retries : array [cluster_t] of retry_t;
  lrc_holds   : array [cluster_t] of array [record_t] of boolean;
  req_copies  : array [cluster_t] of array [request_t] of copies_t;

-- ----------------------------------------------------------------------------
-- Functions
-- ----------------------------------------------------------------------------

function tag_of(k : request_t) : tag_t;
begin
  return (RESET_TAG + 1 + k) % TAG_MODULUS;
end;

function requests_of(c : cluster_t) : made_t;
begin
  if c = CLUSTERS-1 then return 1; else return REQUESTS; end;
end;

function count_free() : rec_count_t;
var n : rec_count_t;
begin
  n := 0;
  for r : record_t do
    if record_free[r] then n := n + 1; end;
  end;
  return n;
end;

-- owned(c) once the grant in S3, if any, is written
function owned_after(c : cluster_t) : 0..CEILING+1;
begin
  if s3.valid & s3.cluster = c & s3.class = CLASS_NEW & s3.answer.grant then
    return owned[c] + 1;
  end;
  return owned[c];
end;

function unused_after() : unused_t;
var n : unused_t;
begin
  n := 0;
  for c : cluster_t do
    if owned_after(c) < quota[c] then n := n + quota[c] - owned_after(c); end;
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

function holders(r : record_t) : 0..CLUSTERS;
var n : 0..CLUSTERS;
begin
  n := 0;
  for c : cluster_t do
    if lrc_holds[c][r] then n := n + 1; end;
  end;
  return n;
end;

function same_cluster_ahead() : boolean;
begin
  return (s2.valid & s2.cluster = s1.cluster)
       | (s3.valid & s3.cluster = s1.cluster);
end;

function quiet() : boolean;
begin
  if s1.valid | s2.valid | s3.valid | queue_count != 0 then return false; end;
  for c : cluster_t do
    if lrc_state[c] != LRC_DONE then return false; end;
    for k : request_t do
      if req_copies[c][k] != 0 then return false; end;
    end;
  end;
  return true;
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.valid := false;
end;

-- LRC receipt of one answer from the RSP network
procedure deliver(e : rsp_entry_t);
var c : cluster_t;
begin
  c := e.cluster;
  if lrc_state[c] = LRC_WAIT & e.tag = tag_of(lrc_made[c]) then
    assert e.request = lrc_made[c] "answer accepted for another request";
    if e.answer.grant then
      assert !record_free[e.answer.rec] & record_owner[e.answer.rec] = c
        "granted record not owned by the cluster";
      assert record_repair[e.answer.rec] = e.request
        "granted record holds another repair";
      assert !lrc_holds[c][e.answer.rec] "record granted twice";
      lrc_holds[c][e.answer.rec] := true;
    end;
    lrc_made[c] := lrc_made[c] + 1;
    undefine lrc_retries[c];
    if lrc_made[c] = requests_of(c) then
      lrc_state[c] := LRC_DONE;
    else
      lrc_state[c] := LRC_IDLE;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

-- Clusters 0 and 1 have one reserved record each and cluster 2 none. One record
-- is left for the shared pool, so the second requests of clusters 0 and 1 and
-- the request of cluster 2 race for it.
startstate "reset"
  undefine record_owner;
  undefine record_repair;
  undefine stored;
  undefine queue;
  undefine lrc_retries;

  for r : record_t do
    record_free[r] := true;
  end;
  free_count := RECORDS;

  quota[0] := 1;
  quota[1] := 1;
  quota[2] := 0;
  cap := 1;
  unused_total := 2;

  for c : cluster_t do
    last_tag[c] := RESET_TAG;
    answer_valid[c] := false;
    owned[c] := 0;
    lrc_state[c] := LRC_IDLE;
    lrc_made[c] := 0;
    for r : record_t do
      lrc_holds[c][r] := false;
    end;
    for k : request_t do
      req_copies[c][k] := 0;
    end;
  end;

  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  queue_count := 0;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

-- One rule firing is one clock edge. The arrival a names the cluster whose REQ
-- packet reaches S1 in this cycle (CLUSTERS for none), k its request, and
-- drain whether the mesh takes the head of the outbound RSP queue.
ruleset a : arrival_t; k : request_t; drain : boolean do
  rule "clock"
    (a = CLUSTERS & k = 0)
    | (a < CLUSTERS & req_copies[a][k] > 0)
  ==>
  var s3_leaves  : boolean;
  var s2_leaves  : boolean;
  var s1_leaves  : boolean;
  var s1_drops   : boolean;
  var found      : boolean;
  var pick       : record_t;
  var c          : cluster_t;
  var next_s1    : stage_t;
  var next_s2    : stage_t;
  var next_s3    : stage_t;
  var t          : tag_t;
  var e          : rsp_entry_t;
  begin
    undefine pick;
    undefine e;
    next_s1 := s1;
    next_s2 := s2;
    next_s3 := s3;

    -- handshakes from registered state
    s3_leaves := s3.valid & queue_count < QUEUE_DEPTH;
    s2_leaves := s2.valid & (!s3.valid | s3_leaves);
    s1_leaves := false;
    s1_drops := false;
    if s1.valid & !(STALL_SAME_CLUSTER & same_cluster_ahead()) then
      t := tag_of(s1.request);
      c := s1.cluster;
      if t = (last_tag[c] + 1) % TAG_MODULUS then
        s1_leaves := !s2.valid | s2_leaves;
      elsif t = last_tag[c] & answer_valid[c] then
        s1_leaves := !s2.valid | s2_leaves;
      else
        s1_drops := true;
      end;
    end;

    -- S1 classify, reading the table before S3 writes it
    if s1_leaves then
      c := s1.cluster;
      next_s2 := s1;
      if tag_of(s1.request) = last_tag[c] then
        next_s2.class := CLASS_DUPLICATE;
        next_s2.answer := stored[c];
        undefine next_s2.reserve;
        undefine next_s2.ceiling_hit;
        undefine next_s2.cap_hit;
      else
        next_s2.class := CLASS_NEW;
        next_s2.reserve := owned[c] < quota[c];
        next_s2.ceiling_hit := owned[c] >= CEILING;
        next_s2.cap_hit := owned[c] >= quota[c] + cap;
        undefine next_s2.answer;
      end;
    end;

    -- S3 commit
    if s3_leaves then
      c := s3.cluster;
      if s3.class = CLASS_NEW then
        assert tag_of(s3.request) = (last_tag[c] + 1) % TAG_MODULUS
          "request processed twice";
        last_tag[c] := tag_of(s3.request);
        answer_valid[c] := true;
        stored[c] := s3.answer;
        if s3.answer.grant then
          owned[c] := owned[c] + 1;
          record_owner[s3.answer.rec] := c;
          record_repair[s3.answer.rec] := s3.request;
        end;
      end;
      e.cluster := c;
      e.tag := tag_of(s3.request);
      e.request := s3.request;
      e.answer := s3.answer;
      queue[queue_count] := e;
      clear_stage(next_s3);
    end;

    -- S2 allocate
    if s2_leaves then
      next_s3 := s2;
      if s2.class = CLASS_NEW then
        undefine next_s3.answer;
        found := false;
        for r : record_t do
          if !found & record_free[r] then
            found := true;
            pick := r;
          end;
        end;
        next_s3.answer.grant := false;
        if s2.reserve then
          next_s3.answer.grant := true;
        elsif s2.ceiling_hit then
          next_s3.answer.reason := CEILING_HIT;
        elsif s2.cap_hit then
          next_s3.answer.reason := CAP_HIT;
        elsif free_count <= unused_total then
          next_s3.answer.reason := POOL_HELD;
        else
          next_s3.answer.grant := true;
        end;
        if next_s3.answer.grant & !found then
          next_s3.answer.grant := false;
          next_s3.answer.reason := NO_RECORD;
        end;
        if next_s3.answer.grant then
          next_s3.answer.rec := pick;
          record_free[pick] := false;
          free_count := free_count - 1;
          if s2.reserve then
            unused_total := unused_total - 1;
          end;
        else
          assert !s2.reserve "cluster refused inside its quota";
        end;
      end;
      if !s1_leaves then
        clear_stage(next_s2);
      end;
    end;

    -- intake
    if !s1.valid | s1_leaves | s1_drops then
      if a < CLUSTERS then
        req_copies[a][k] := req_copies[a][k] - 1;
        undefine next_s1;
        next_s1.valid := true;
        next_s1.cluster := a;
        next_s1.request := k;
      else
        clear_stage(next_s1);
      end;
    end;

    -- RSP queue to the mesh and on to the cache
    if drain & queue_count > 0 & !(s3_leaves & queue_count = 0) then
      deliver(queue[0]);
      for i : queue_index_t do
        if i < QUEUE_DEPTH-1 then queue[i] := queue[i+1]; end;
      end;
      undefine queue[QUEUE_DEPTH-1];
      queue_count := queue_count - 1;
    end;
    if s3_leaves then
      queue_count := queue_count + 1;
    end;

    s1 := next_s1;
    s2 := next_s2;
    s3 := next_s3;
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

  rule "lrc retries request"
    lrc_state[c] = LRC_WAIT & lrc_retries[c] < RETRY_LIMIT
  ==>
  begin
    req_copies[c][lrc_made[c]] := req_copies[c][lrc_made[c]] + 1;
    lrc_retries[c] := lrc_retries[c] + 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "free count matches the bitmap"
  free_count = count_free();

invariant "unused quota total matches the table"
  unused_total = unused_after();

invariant "reservation backed"
  free_count >= unused_total;

invariant "record held by at most one cluster"
  forall r : record_t do holders(r) <= 1 endforall;

invariant "held record owned by the cluster"
  forall c : cluster_t do
    forall r : record_t do
      lrc_holds[c][r] -> (!record_free[r] & record_owner[r] = c)
    endforall
  endforall;

invariant "every grant reaches its cache once"
  quiet() -> forall c : cluster_t do owned[c] = held_by(c) endforall;

liveness "every request answered"
  forall c : cluster_t do lrc_state[c] = LRC_DONE endforall;

cover "duplicate held in S1 behind its original"
  s1.valid & same_cluster_ahead()
  & ((s2.valid & s2.cluster = s1.cluster & s2.request = s1.request)
     | (s3.valid & s3.cluster = s1.cluster & s3.request = s1.request));

cover "new requests of two clusters back to back"
  s2.valid & s3.valid & s2.class = CLASS_NEW & s3.class = CLASS_NEW
  & s2.cluster != s3.cluster;

cover "two clusters race for the last free record"
  s2.valid & s3.valid & s2.class = CLASS_NEW & s3.class = CLASS_NEW
  & s2.cluster != s3.cluster & s3.answer.grant & free_count = 1
  & !s2.reserve;

cover "S3 held by a full RSP queue"
  s3.valid & s2.valid & queue_count = QUEUE_DEPTH;

cover "duplicate answered from the stored answer"
  s3.valid & s3.class = CLASS_DUPLICATE;
