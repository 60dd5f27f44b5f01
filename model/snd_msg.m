-- =============================================================================
-- snd_msg.m
-- Message model of one port's ordering and containment
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  HOSTS      : 2;     -- host requests in one run
  POSTS      : 2;     -- device posted TLPs in one run
  TAGS       : 2;     -- tag values
  LINES      : 2;     -- completion ring lines per host read
  FUNCS      : 2;     -- device functions
  RO_MODE    : true;  -- relaxed ordering enabled
  IDO_MODE   : true;  -- ID-based ordering enabled
  FAULTS     : true;  -- one containment or surprise link down in the run

type
  host_t    : 0..HOSTS-1;
  hcount_t  : 0..HOSTS;
  post_t    : 1..POSTS;
  seq_t     : 0..POSTS;
  tag_t     : 0..TAGS-1;
  tcount_t  : 0..TAGS;
  line_t    : 0..LINES-1;
  upto_t    : 0..LINES;
  func_t    : 0..FUNCS-1;

  hkind_t   : enum { HK_WRITE, HK_READ };
  hstate_t  : enum { HS_IDLE, HS_OPEN, HS_DONE };
  pkind_t   : enum { PK_WRITE, PK_INTR };   -- PK_INTR is an MSI or INTx message
  pstate_t  : enum { PS_QUEUED, PS_ISSUED, PS_DONE, PS_DROPPED };
  tstate_t  : enum { TS_FREE, TS_BUSY, TS_QUAR };
  dstate_t  : enum { DR_NONE, DR_FENCE, DR_AXI, DR_CPLQ, DR_DRAIN };

  -- completion ring line of one host read
  line_r : record
    filled : boolean;
    valid  : boolean;
    err    : boolean;
    owner  : host_t;   -- request whose data the line holds
    need   : seq_t;    -- posted TLPs that must be done first (ghost)
    ido    : boolean;  -- need covers only the function below (ghost)
    fid    : func_t;
  end;

  host_r : record
    st     : hstate_t;   -- only reads stay open
    tag    : tag_t;
    stamp  : hcount_t;  -- NP stamp, P enqueue count
    wenq   : hcount_t;  -- P enqueue number while queued (ghost)
    beats  : upto_t;
    lines  : array [line_t] of line_r;
  end;

  tag_r : record
    st         : tstate_t;
    owner      : host_t;
    next       : upto_t;   -- expected lower address, in lines
    armed      : boolean;  -- timer running
    pend       : boolean;
    pend_upto  : upto_t;
    pend_stamp : seq_t;
    pend_final : boolean;
  end;

  post_r : record
    kind : pkind_t;
    fid  : func_t;
    st   : pstate_t;
  end;

  -- device read, from RX to the completion seen by the device
  dread_r : record
    st     : dstate_t;
    stamp  : seq_t;    -- upstream fence
    ro     : boolean;
    value  : seq_t;
    cstamp : hcount_t; -- downstream stamp of its completion
    need   : seq_t;    -- ghost, as for lines
    ido    : boolean;
    fid    : func_t;
  end;

  -- device side of a host read
  dhost_r : record
    open : boolean;
    tag  : tag_t;
    next : upto_t;
  end;

var
  -- port and link
  dl_up        : boolean;
  link_disable : boolean;
  contained    : boolean;
  release_sw   : boolean;
  dl_seen_low  : boolean;

  -- host bridge and scheduler
  host         : array [host_t] of host_r;
  p_enq        : hcount_t;
  p_grant      : hcount_t;
  npq          : array [host_t] of host_t;
  npq_n        : hcount_t;

  -- tracker
  tag          : array [tag_t] of tag_r;
  free_list    : array [tag_t] of tag_t;
  free_n       : tcount_t;

  -- upstream
  post         : array [post_t] of post_r;
  post_seq     : seq_t;
  post_retired : seq_t;
  ido_table    : array [func_t] of seq_t;
  dread        : dread_r;
  mem_value    : seq_t;

  -- device
  dhost        : array [host_t] of dhost_r;
  dread_open   : boolean;  -- device waits for its read data
  dread_expect : seq_t;    -- newest write the data must include
  last_write   : array [func_t] of seq_t;
  posts_left   : seq_t;
  dread_left   : boolean;
  fault_left   : boolean;
  idle_phase   : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function port_up() : boolean;
begin
  return dl_up & !link_disable;
end;

function post_done(i : post_t) : boolean;
begin
  return post[i].st = PS_DONE | post[i].st = PS_DROPPED;
end;

-- every posted TLP before need, of function fid when ido, is done
function posted_before_done(need : seq_t; ido : boolean; fid : func_t) : boolean;
begin
  for i : post_t do
    if i <= need & !post_done(i) & (!ido | post[i].fid = fid) then
      return false;
    endif;
  end;
  return true;
end;

-- every host write enqueued before stamp has left the P queue
function writes_before_gone(stamp : hcount_t) : boolean;
begin
  for h : host_t do
    if !isundefined(host[h].wenq) then
      if host[h].wenq <= stamp then
        return false;
      endif;
    endif;
  end;
  return true;
end;

function pool_dry() : boolean;
begin
  return forall t : tag_t do tag[t].st = TS_QUAR end;
end;

procedure free_tag(t : tag_t);
begin
  undefine tag[t];
  tag[t].st := TS_FREE;
  free_list[free_n] := t;
  free_n := free_n + 1;
end;

procedure clear_line(h : host_t; l : line_t);
begin
  undefine host[h].lines[l];
  host[h].lines[l].filled := false;
  host[h].lines[l].valid := false;
  host[h].lines[l].err := false;
end;

procedure fail_lines(h : host_t; all_unreturned : boolean);
begin
  for l : line_t do
    if l >= host[h].beats & (all_unreturned | !host[h].lines[l].valid) then
      undefine host[h].lines[l];
      host[h].lines[l].filled := true;
      host[h].lines[l].valid := true;
      host[h].lines[l].err := true;
    endif;
  end;
end;

procedure retire_posted();
begin
  while post_retired < post_seq & post_done(post_retired + 1) do
    post_retired := post_retired + 1;
    undefine post[post_retired];
    post[post_retired].st := PS_DONE;
  end;
end;

-- =============================================================================
-- Flush, containment and link down
-- =============================================================================

procedure flush_port();
begin
  -- tracker fails every outstanding tag
  for t : tag_t do
    if tag[t].st = TS_BUSY then
      fail_lines(tag[t].owner, false);
      free_tag(t);
    endif;
  end;

  -- queued NP and P discarded, a discard counts as a grant
  for i : host_t do
    undefine npq[i];
  end;
  npq_n := 0;
  for h : host_t do
    undefine host[h].wenq;
  end;
  p_grant := p_enq;

  -- upstream posted TLPs not yet on AXI
  for i : post_t do
    if i > post_retired & i <= post_seq then
      if post[i].st = PS_QUEUED then
        post[i].st := PS_DROPPED;
      endif;
    endif;
  end;
  retire_posted();

  -- device read, an issued AXI read drains
  if dread.st = DR_AXI then
    dread.st := DR_DRAIN;
  elsif dread.st = DR_FENCE | dread.st = DR_CPLQ then
    undefine dread;
    dread.st := DR_NONE;
  endif;
end;

procedure contain();
begin
  if !contained then
    cover "containment with a dry tag pool" pool_dry();
    contained := true;
    link_disable := true;
    flush_port();

    -- released read data not yet on R is gated as well
    for h : host_t do
      if host[h].st = HS_OPEN then
        fail_lines(h, true);
      endif;
    end;
  endif;
end;

procedure link_down();
begin
  dl_up := false;
  dl_seen_low := true;
  link_disable := true;
  flush_port();

  -- timed-out tag values return only here
  cover "link down returns a dry tag pool" pool_dry();
  for t : tag_t do
    if tag[t].st = TS_QUAR then
      free_tag(t);
    endif;
  end;

  -- the device loses its state
  for h : host_t do
    undefine dhost[h];
    dhost[h].open := false;
  end;
  dread_open := false;
  undefine dread_expect;
  for f : func_t do
    last_write[f] := 0;
  end;
end;

-- =============================================================================
-- Tracker acceptance
-- =============================================================================

procedure accept_cpl(data_owner : host_t; t : tag_t; first : upto_t; count : upto_t;
                     ro : boolean; ido : boolean; fid : func_t);
var
  h          : host_t;
  needs_wait : boolean;
  stamp      : seq_t;
  need       : seq_t;
begin
  if !port_up() then
    return;
  endif;

  -- lookup and byte count check, unexpected or malformed is dropped
  cover "late completion dropped on a timed-out value" tag[t].st = TS_QUAR;
  if tag[t].st != TS_BUSY | first != tag[t].next then
    return;
  endif;

  -- ring write
  h := tag[t].owner;
  needs_wait := !(ro & RO_MODE);
  if needs_wait then
    need := post_seq;
  else
    need := 0;
  endif;
  for l : line_t do
    if l >= first & l < first + count then
      assert !host[h].lines[l].filled "completion line written twice";
      host[h].lines[l].filled := true;
      host[h].lines[l].owner := data_owner;
      host[h].lines[l].err := false;
      host[h].lines[l].need := need;
      if need > 0 & ido & IDO_MODE then
        host[h].lines[l].ido := true;
        host[h].lines[l].fid := fid;
      else
        host[h].lines[l].ido := false;
      endif;
    endif;
  end;

  -- expected lower address, timer
  tag[t].next := first + count;
  if tag[t].next = LINES then
    tag[t].armed := false;
  endif;

  -- one pending release per tag
  if ido & IDO_MODE then
    stamp := ido_table[fid];
  else
    stamp := post_seq;
  endif;
  if tag[t].pend & post_retired < tag[t].pend_stamp then
    cover "completion overwrites an unmet release" true;
    if needs_wait & stamp > tag[t].pend_stamp then
      tag[t].pend_stamp := stamp;
    endif;
  elsif needs_wait then
    tag[t].pend_stamp := stamp;
  else
    tag[t].pend_stamp := 0;
  endif;
  tag[t].pend := true;
  tag[t].pend_upto := tag[t].next;
  tag[t].pend_final := tag[t].next = LINES;
end;

-- =============================================================================
-- Start
-- =============================================================================

-- Both modes on. A mode that is off acts as TLPs with the bit clear,
-- which the device rules also send.
startstate "reset"
  begin
    dl_up := true;
    link_disable := false;
    contained := false;
    release_sw := false;
    dl_seen_low := false;

    for h : host_t do
      undefine host[h];
      host[h].st := HS_IDLE;
      host[h].beats := 0;
      for l : line_t do
        clear_line(h, l);
      end;
      undefine npq[h];
      undefine dhost[h];
      dhost[h].open := false;
    end;
    p_enq := 0;
    p_grant := 0;
    npq_n := 0;

    free_n := 0;
    for t : tag_t do
      undefine free_list[t];
    end;
    for t : tag_t do
      free_tag(t);
    end;

    for i : post_t do
      undefine post[i];
    end;
    post_seq := 0;
    post_retired := 0;
    for f : func_t do
      ido_table[f] := 0;
      last_write[f] := 0;
    end;
    undefine dread;
    dread.st := DR_NONE;
    mem_value := 0;

    dread_open := false;
    undefine dread_expect;
    posts_left := POSTS;
    dread_left := true;
    fault_left := FAULTS;
    idle_phase := false;
  end;

-- =============================================================================
-- Host requests
-- =============================================================================

ruleset h : host_t; kind : hkind_t do
  rule "host request"
    host[h].st = HS_IDLE
    & (h = 0 | host[h = 0 ? 0 : h - 1].st != HS_IDLE)
    & (kind = HK_WRITE | !port_up() | free_n > 0)
  ==>
  var
    t : tag_t;
  begin
    if !port_up() then
      -- answered at once without a TLP
      cover "host request to a port that is down" true;
      host[h].st := HS_DONE;
    elsif kind = HK_WRITE then
      -- early B once the write is in the P queue
      p_enq := p_enq + 1;
      host[h].wenq := p_enq;
      host[h].st := HS_DONE;
    else
      t := free_list[0];
      for i : tag_t do
        if i + 1 < free_n then
          free_list[i] := free_list[i + 1];
        endif;
      end;
      free_n := free_n - 1;
      undefine free_list[free_n];
      tag[t].st := TS_BUSY;
      tag[t].owner := h;
      tag[t].next := 0;
      tag[t].armed := false;
      tag[t].pend := false;
      host[h].tag := t;
      host[h].stamp := p_enq;
      host[h].st := HS_OPEN;
      npq[npq_n] := h;
      npq_n := npq_n + 1;
    endif;
  end;
end;

-- =============================================================================
-- Downstream scheduler and TX
-- =============================================================================

ruleset h : host_t do
  rule "tx posted"
    !isundefined(host[h].wenq)
    & forall j : host_t do isundefined(host[j].wenq) | host[j].wenq >= host[h].wenq end
  ==>
  begin
    assert host[h].wenq = p_grant + 1 "P grant count out of step with the P queue";
    undefine host[h].wenq;
    p_grant := p_grant + 1;
  end;
end;

rule "tx non-posted"
  npq_n > 0 & p_grant >= host[npq[0]].stamp & port_up()
==>
var
  h : host_t;
begin
  h := npq[0];
  assert writes_before_gone(host[h].stamp) "host read passed an earlier host write";
  cover "host read waited on a host write" host[h].stamp > 0;
  for i : host_t do
    if i + 1 < npq_n then
      npq[i] := npq[i + 1];
    endif;
  end;
  npq_n := npq_n - 1;
  undefine npq[npq_n];

  assert tag[host[h].tag].st = TS_BUSY & tag[host[h].tag].owner = h "read sent on a tag it does not own";
  tag[host[h].tag].armed := true;
  assert !dhost[h].open "device got a read twice";
  dhost[h].open := true;
  dhost[h].tag := host[h].tag;
  dhost[h].next := 0;
end;

rule "tx completion"
  dread.st = DR_CPLQ & (p_grant >= dread.cstamp | (dread.ro & RO_MODE)) & port_up()
==>
begin
  assert (dread.ro & RO_MODE) | writes_before_gone(dread.cstamp) "completion passed an earlier host write";
  cover "RO completion passed a host write" !writes_before_gone(dread.cstamp);
  assert dread_open "device got a completion it did not ask for";
  assert dread.value >= dread_expect "device read missed an earlier device write";
  cover "device read saw a write" dread_expect > 0;
  cover "device read after a relink" post_seq > 0 & dread_expect = 0 & mem_value > 0;
  dread_open := false;
  undefine dread_expect;
  undefine dread;
  dread.st := DR_NONE;
end;

-- =============================================================================
-- Tracker timers and release
-- =============================================================================

-- A timed-out value stays quarantined until link down, because the device
-- may answer it at any time before then.
ruleset t : tag_t do
  rule "completion timeout"
    tag[t].st = TS_BUSY & tag[t].armed
  ==>
  begin
    fail_lines(tag[t].owner, false);
    undefine tag[t];
    tag[t].st := TS_QUAR;
  end;

  rule "release"
    tag[t].st = TS_BUSY & tag[t].pend & post_retired >= tag[t].pend_stamp
  ==>
  var
    h : host_t;
  begin
    h := tag[t].owner;
    assert host[h].st = HS_OPEN "release into a finished read";
    for l : line_t do
      if l >= host[h].beats & l < tag[t].pend_upto & !host[h].lines[l].valid then
        assert host[h].lines[l].filled "line released before it was written";
        if !host[h].lines[l].err then
          cover "released completion had waited on a write" host[h].lines[l].need > 0;
          cover "IDO completion released past another function's write"
            host[h].lines[l].ido & !posted_before_done(host[h].lines[l].need, false, 0);
          assert posted_before_done(host[h].lines[l].need, host[h].lines[l].ido, host[h].lines[l].fid)
            "completion released before an earlier device write";
        endif;
        host[h].lines[l].valid := true;
        undefine host[h].lines[l].need;
        undefine host[h].lines[l].ido;
        undefine host[h].lines[l].fid;
      endif;
    end;
    if tag[t].pend_final then
      free_tag(t);
    else
      tag[t].pend := false;
      undefine tag[t].pend_upto;
      undefine tag[t].pend_stamp;
      undefine tag[t].pend_final;
    endif;
  end;
end;

-- =============================================================================
-- Host R engine
-- =============================================================================

ruleset h : host_t do
  rule "host R beat"
    host[h].st = HS_OPEN
    & !(exists j : host_t do j < h & host[j].st = HS_OPEN end)
    & host[h].lines[host[h].beats].valid
  ==>
  var
    b : line_t;
  begin
    b := host[h].beats;
    if !host[h].lines[b].err then
      assert host[h].lines[b].owner = h "read returned another request's data";
      assert !contained "completion data reached R after containment";
    endif;
    clear_line(h, b);
    host[h].beats := b + 1;
    if host[h].beats = LINES then
      host[h].st := HS_DONE;
      undefine host[h].tag;
      undefine host[h].stamp;
      host[h].beats := 0;
    endif;
  end;
end;

-- =============================================================================
-- Device
-- =============================================================================

ruleset h : host_t; split : boolean; ro : boolean; ido : boolean do
  rule "device completion"
    dl_up & dhost[h].open
    & !(split & dhost[h].next != 0)
    & !(ro & ido)
  ==>
  var
    first : upto_t;
    count : upto_t;
    t     : tag_t;
  begin
    first := dhost[h].next;
    if split then
      count := 1;
    else
      count := LINES - first;
    endif;
    t := dhost[h].tag;
    dhost[h].next := first + count;
    if dhost[h].next = LINES then
      undefine dhost[h];
      dhost[h].open := false;
    endif;
    accept_cpl(h, t, first, count, ro, ido, h % FUNCS);
  end;
end;

-- The device sends its posted TLPs from functions 0, 1, 0 and so on.
ruleset kind : pkind_t do
  rule "device posted"
    dl_up & posts_left > 0
  ==>
  var
    f : func_t;
  begin
    f := posts_left % FUNCS;
    posts_left := posts_left - 1;
    if link_disable then
      -- contained port drops RX
    else
      post_seq := post_seq + 1;
      post[post_seq].kind := kind;
      post[post_seq].fid := f;
      post[post_seq].st := PS_QUEUED;
      ido_table[f] := post_seq;
      if kind = PK_WRITE then
        last_write[f] := post_seq;
      endif;
    endif;
  end;
end;

ruleset ro : boolean; ido : boolean; f : func_t do
  rule "device read"
    dl_up & dread_left & !dread_open
    & !(ro & ido) & (ido | f = 0)
  ==>
  var
    expect : seq_t;
  begin
    dread_left := false;
    dread_open := true;
    if ido & IDO_MODE then
      expect := last_write[f];
    else
      expect := 0;
      for g : func_t do
        if last_write[g] > expect then
          expect := last_write[g];
        endif;
      end;
    endif;
    dread_expect := expect;

    if !link_disable then
      assert dread.st = DR_NONE "device read entry busy";
      dread.st := DR_FENCE;
      dread.ro := ro;
      dread.need := post_seq;
      if ido & IDO_MODE then
        dread.stamp := ido_table[f];
        dread.ido := true;
        dread.fid := f;
      else
        dread.stamp := post_seq;
        dread.ido := false;
      endif;
    endif;
  end;
end;

-- Any error of the selected classes, at any time. Errors are otherwise
-- handled as with the trigger off, so this covers every trigger mode.
rule "containment"
  dl_up & fault_left & !link_disable
==>
begin
  fault_left := false;
  contain();
end;

-- =============================================================================
-- Upstream DMA bridge and memory
-- =============================================================================

ruleset i : post_t do
  rule "memory AW"
    !link_disable & i > post_retired & i <= post_seq
    & post[i].kind = PK_WRITE & post[i].st = PS_QUEUED
    & forall j : post_t do
        !(j > post_retired & j < i) | (post[j].kind = PK_WRITE & post[j].st != PS_QUEUED)
      end
  ==>
  begin
    post[i].st := PS_ISSUED;
  end;

  rule "memory B"
    i > post_retired & i <= post_seq & post[i].st = PS_ISSUED
    & forall j : post_t do
        !(j > post_retired & j < i) | post[j].st != PS_ISSUED
      end
  ==>
  begin
    cover "write drained after a fault" link_disable;
    post[i].st := PS_DONE;
    mem_value := i;
    retire_posted();
  end;

  rule "interrupt message"
    !link_disable & i = post_retired + 1 & i <= post_seq
    & post[i].st = PS_QUEUED & post[i].kind != PK_WRITE
  ==>
  begin
    assert posted_before_done(i - 1, false, 0) "interrupt raised before an earlier write's BRESP";
    cover "interrupt raised after a write" i > 1;
    post[i].st := PS_DONE;
    retire_posted();
  end;
end;

rule "memory AR"
  !link_disable & dread.st = DR_FENCE & post_retired >= dread.stamp
==>
begin
  assert posted_before_done(dread.need, dread.ido, dread.fid) "device read issued before an earlier write's BRESP";
  dread.st := DR_AXI;
  undefine dread.stamp;
  undefine dread.need;
  undefine dread.ido;
  undefine dread.fid;
end;

rule "memory R"
  dread.st = DR_AXI | dread.st = DR_DRAIN
==>
begin
  if dread.st = DR_DRAIN then
    cover "device read drained after a fault" true;
    undefine dread;
    dread.st := DR_NONE;
  else
    dread.value := mem_value;
    dread.cstamp := p_enq;
    dread.st := DR_CPLQ;
  endif;
end;

-- =============================================================================
-- Link and software
-- =============================================================================

rule "link down"
  dl_up & link_disable
==>
begin
  link_down();
end;

rule "surprise link down"
  dl_up & !link_disable & fault_left
==>
begin
  fault_left := false;
  link_down();
end;

rule "software release"
  contained & !release_sw
==>
begin
  cover "release written before the drain ended" !dl_seen_low
    | (exists i : post_t do i <= post_seq & post[i].st = PS_ISSUED end)
    | dread.st != DR_NONE;
  release_sw := true;
end;

rule "link_disable low"
  link_disable & dl_seen_low & (!contained | release_sw)
  & !(exists i : post_t do i <= post_seq & post[i].st = PS_ISSUED end)
  & dread.st = DR_NONE
==>
begin
  assert post_retired = post_seq "drain ended with posted TLPs not retired";
  cover "port back after containment" contained;
  cover "port back after link down" !contained;
  link_disable := false;
  contained := false;
  release_sw := false;
  dl_seen_low := false;
end;

rule "link up"
  !dl_up & !link_disable
==>
begin
  dl_up := true;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function settled() : boolean;
begin
  return (forall h : host_t do host[h].st != HS_OPEN end)
       & post_retired = post_seq
       & dread.st = DR_NONE
       & (forall h : host_t do isundefined(host[h].wenq) end)
       & npq_n = 0
       & (forall t : tag_t do tag[t].st != TS_BUSY end);
end;

-- A settled run may idle. Every other rule moves the run forward, so a
-- state whose rules all leave it unchanged is a deadlock.
rule "idle"
  settled()
==>
begin
  idle_phase := !idle_phase;
end;

invariant "retired never passes received"
  post_retired <= post_seq;

invariant "free list holds exactly the free tags"
  forall t : tag_t do
    (tag[t].st = TS_FREE)
    = (exists i : tag_t do i < free_n & free_list[i] = t end)
  end
  & forall i : tag_t do
      forall j : tag_t do
        !(i < j & j < free_n) | free_list[i] != free_list[j]
      end
    end;

invariant "contained port holds the link disabled"
  !contained | link_disable;
