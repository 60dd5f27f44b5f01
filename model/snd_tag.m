-- =============================================================================
-- snd_tag.m
-- Cycle model of the tracker's tag pipeline
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  READS : 3;  -- host reads in one run
  SLOTS : 2;  -- read table entries
  TAGS  : 2;  -- tag values
  LINES : 2;  -- completion ring lines per read

type
  req_t    : 0..READS-1;
  rsel_t   : 0..READS;    -- READS selects nothing
  slot_t   : 0..SLOTS-1;
  tag_t    : 0..TAGS-1;
  tsel_t   : 0..TAGS;     -- TAGS selects nothing
  tcount_t : 0..TAGS;
  line_t   : 0..LINES-1;
  upto_t   : 0..LINES;

  tstate_t  : enum { TS_FREE, TS_BUSY, TS_QUAR, TS_HOLD };
  trigger_t : enum { TRIG_OFF, TRIG_FATAL_ONLY, TRIG_ANY_UNCOR };

  line_r : record
    filled : boolean;  -- payload written (ghost)
    valid  : boolean;  -- R progress, set by release
    err    : boolean;  -- R response
    data   : req_t;    -- request whose payload the line holds (ghost)
  end;

  slot_r : record
    busy     : boolean;
    req      : req_t;
    tag      : tag_t;
    sent     : boolean;  -- MRd left on TX
    ended    : boolean;  -- tracker ended the request (ghost)
    returned : upto_t;   -- R beats handed over
    lines    : array [line_t] of line_r;
  end;

  tag_r : record
    st    : tstate_t;
    slot  : slot_t;
    next  : upto_t;    -- expected lower address, in lines
    armed : boolean;   -- timer running
    pend  : boolean;   -- pending release
    from  : upto_t;
    upto  : upto_t;
    met   : boolean;   -- sticky fence-met bit
    final : boolean;
  end;

  dev_r : record
    open : boolean;
    tag  : tag_t;
    next : upto_t;
  end;

var
  slot        : array [slot_t] of slot_r;
  tag         : array [tag_t] of tag_r;
  free_list   : array [tag_t] of tag_t;
  free_n      : tcount_t;
  reqs_left   : rsel_t;
  trigger     : trigger_t;
  contained   : boolean;
  flush_left  : boolean;  -- one fault of any kind in the run
  contain_due : boolean;  -- error of the trigger's classes last cycle

  -- RX TLP in progress, captured on its sop beat
  rx_active   : boolean;
  rx_req      : req_t;
  rx_tag      : tag_t;
  rx_first    : upto_t;
  rx_count    : upto_t;
  rx_beat     : upto_t;
  rx_ok       : boolean;

  -- R output register
  r_valid     : boolean;
  r_slot      : slot_t;

  dev         : array [req_t] of dev_r;
  idle_phase  : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure join_free(t : tag_t);
begin
  assert tag[t].st != TS_FREE "tag freed twice";
  undefine tag[t];
  tag[t].st := TS_FREE;
  free_list[free_n] := t;
  free_n := free_n + 1;
end;

-- a value freed by flush waits for the RX TLP to end
procedure leave_tag(t : tag_t);
begin
  if rx_active then
    cover "freed tag value held for an RX TLP" true;
    undefine tag[t];
    tag[t].st := TS_HOLD;
  else
    join_free(t);
  endif;
end;

procedure fail_lines(s : slot_t; all_unreturned : boolean);
begin
  for l : line_t do
    if l >= slot[s].returned & !(r_valid & r_slot = s & l = slot[s].returned)
       & (all_unreturned | !slot[s].lines[l].valid) then
      slot[s].lines[l].valid := true;
      slot[s].lines[l].err := true;
    endif;
  end;
end;

procedure clear_line(s : slot_t; l : line_t);
begin
  undefine slot[s].lines[l];
  slot[s].lines[l].filled := false;
  slot[s].lines[l].valid := false;
  slot[s].lines[l].err := false;
end;

function pool_dry() : boolean;
begin
  return forall t : tag_t do tag[t].st = TS_QUAR end;
end;

function oldest_slot(s : slot_t) : boolean;
begin
  return slot[s].busy
       & forall o : slot_t do !slot[o].busy | slot[o].req >= slot[s].req end;
end;

-- =============================================================================
-- Start
-- =============================================================================

ruleset mode : trigger_t do
  startstate "reset"
  begin
    trigger := mode;
    for s : slot_t do
      undefine slot[s];
      slot[s].busy := false;
      for l : line_t do
        clear_line(s, l);
      end;
    end;
    free_n := 0;
    for t : tag_t do
      undefine free_list[t];
      tag[t].st := TS_BUSY;
    end;
    for t : tag_t do
      join_free(t);
    end;
    reqs_left := READS;
    contained := false;
    flush_left := true;
    contain_due := false;

    rx_active := false;
    undefine rx_req;
    undefine rx_tag;
    undefine rx_first;
    undefine rx_count;
    undefine rx_beat;
    undefine rx_ok;

    r_valid := false;
    undefine r_slot;

    for r : req_t do
      undefine dev[r];
      dev[r].open := false;
    end;
    idle_phase := false;
  end;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- ar     host AR accepted and given a slot and a tag
-- tx     oldest unsent MRd leaves on TX, its timer starts
-- rx     sop of a completion for that request, or 0 for the next beat
-- split  the completion carries one line of two
-- expire timer of that tag fires
-- fence  fence of that tag's pending release is met
-- flush  containment or link down
-- relink link down and back up after the flush
-- rready host R ready

ruleset ar : boolean; tx : boolean; rx : rsel_t; split : boolean;
        expire : tsel_t; fence : tsel_t;
        flush : boolean; relink : boolean; rready : boolean do
  rule "cycle"
    -- host AR
    (!ar | (reqs_left > 0 & !contained & free_n > 0
            & exists s : slot_t do !slot[s].busy end))
    -- TX
    & (!tx | (!contained
              & exists s : slot_t do slot[s].busy & !slot[s].sent & !slot[s].ended end))
    -- RX beat
    & (rx = READS
       | (rx_active & rx = 0)
       | (!rx_active & !contained & dev[rx = READS ? 0 : rx].open))
    & (!split | (!rx_active & rx != READS & dev[rx = READS ? 0 : rx].next = 0))
    -- timer and fence
    & (expire = TAGS | (tag[expire = TAGS ? 0 : expire].st = TS_BUSY
                        & tag[expire = TAGS ? 0 : expire].armed))
    & (fence = TAGS | (tag[fence = TAGS ? 0 : fence].st = TS_BUSY
                       & tag[fence = TAGS ? 0 : fence].pend
                       & !tag[fence = TAGS ? 0 : fence].met))
    -- flush and relink, a link down can always end a dry pool
    & (!flush | (!contained & (flush_left | contain_due | pool_dry())))
    & (!contain_due | flush)
    & (!relink | (contained & !flush))
    & (!rready | r_valid)
  ==>
  var
    released : array [tag_t] of boolean;
    s        : slot_t;
    t        : tag_t;
    l        : line_t;
    found    : boolean;
    accept   : boolean;
    expired  : boolean;
    was_dry  : boolean;
    stall    : boolean;
  begin
    was_dry := pool_dry();
    expired := false;

    -- tag and slot allocation
    if ar then
      found := false;
      for o : slot_t do
        if !found & !slot[o].busy then
          s := o;
          found := true;
        endif;
      end;
      t := free_list[0];
      cover "tag value reused" reqs_left < READS - 1;
      for i : tag_t do
        if i + 1 < free_n then
          free_list[i] := free_list[i + 1];
        endif;
      end;
      free_n := free_n - 1;
      undefine free_list[free_n];
      assert tag[t].st = TS_FREE "allocated tag not free";
      tag[t].st := TS_BUSY;
      tag[t].slot := s;
      tag[t].next := 0;
      tag[t].armed := false;
      tag[t].pend := false;
      slot[s].busy := true;
      slot[s].req := READS - reqs_left;
      slot[s].tag := t;
      slot[s].sent := false;
      slot[s].ended := false;
      slot[s].returned := 0;
      reqs_left := reqs_left - 1;
    endif;

    -- TX of the oldest unsent MRd
    if tx then
      found := false;
      for o : slot_t do
        if !found & slot[o].busy & !slot[o].sent & !slot[o].ended then
          if forall p : slot_t do
               !(slot[p].busy & !slot[p].sent & !slot[p].ended) | slot[p].req >= slot[o].req
             end then
            s := o;
            found := true;
          endif;
        endif;
      end;
      slot[s].sent := true;
      tag[slot[s].tag].armed := true;
      assert !dev[slot[s].req].open "device got a read twice";
      dev[slot[s].req].open := true;
      dev[slot[s].req].tag := slot[s].tag;
      dev[slot[s].req].next := 0;
    endif;

    -- R handshake
    if rready then
      s := r_slot;
      l := slot[s].returned;
      assert slot[s].busy & slot[s].lines[l].valid "R beat without a released line";
      if !slot[s].lines[l].err then
        assert slot[s].lines[l].filled & slot[s].lines[l].data = slot[s].req
          "read returned another request's data";
      endif;
      clear_line(s, l);
      slot[s].returned := l + 1;
      r_valid := false;
      undefine r_slot;
      if slot[s].returned = LINES then
        assert slot[s].ended "read answered before its request ended";
        undefine slot[s];
        slot[s].busy := false;
        for k : line_t do
          clear_line(s, k);
        end;
      endif;
    endif;

    -- release, one pending release per tag, all tags in parallel
    for u : tag_t do
      released[u] := false;
      if tag[u].st = TS_BUSY & tag[u].pend & tag[u].met then
        released[u] := true;
        s := tag[u].slot;
        assert slot[s].busy & slot[s].tag = u "release into a read the tag does not own";
        for k : line_t do
          if k >= tag[u].from & k < tag[u].upto then
            assert slot[s].lines[k].filled & !slot[s].lines[k].valid "line released twice or unwritten";
            slot[s].lines[k].valid := true;
          endif;
        end;
        if tag[u].final then
          assert slot[s].ended "tag freed before its request ended";
          join_free(u);
        else
          tag[u].pend := false;
          undefine tag[u].from;
          undefine tag[u].upto;
          undefine tag[u].met;
          undefine tag[u].final;
        endif;
      endif;
    end;

    -- RX beat, lookup on sop
    if rx != READS then
      if !rx_active then
        rx_active := true;
        rx_req := rx;
        rx_tag := dev[rx].tag;
        rx_first := dev[rx].next;
        if split then
          rx_count := 1;
        else
          rx_count := LINES - rx_first;
        endif;
        rx_beat := 0;
        rx_ok := tag[rx_tag].st = TS_BUSY & tag[rx_tag].next = rx_first;
        dev[rx].next := rx_first + rx_count;
        if dev[rx].next = LINES then
          undefine dev[rx];
          dev[rx].open := false;
        endif;
      endif;

      -- ring write while the tag is live
      if rx_ok & !contained & tag[rx_tag].st = TS_BUSY then
        s := tag[rx_tag].slot;
        l := rx_first + rx_beat;
        assert !slot[s].lines[l].filled & !slot[s].lines[l].valid "payload over a written line";
        slot[s].lines[l].filled := true;
        slot[s].lines[l].data := rx_req;
      endif;
      rx_beat := rx_beat + 1;

      -- acceptance at the last beat
      if rx_beat = rx_count then
        t := rx_tag;
        accept := rx_ok & !contained & tag[t].st = TS_BUSY & tag[t].next = rx_first;
        cover "completion dropped on a quarantined tag" tag[t].st = TS_QUAR;
        cover "late completion dropped after two later reads"
          tag[t].st = TS_QUAR & rx_req = 0 & reqs_left = 0;
        cover "completion accepted in its timer's last cycle" accept & expire = t;
        cover "completion accepted as its pending release leaves" accept & released[t];
        cover "completion overwrites an unmet release" accept & tag[t].pend;
        if accept then
          s := tag[t].slot;
          tag[t].next := rx_first + rx_count;
          if !tag[t].pend then
            tag[t].from := rx_first;
          endif;
          tag[t].pend := true;
          tag[t].upto := tag[t].next;
          tag[t].met := false;
          tag[t].final := tag[t].next = LINES;
          if tag[t].final then
            assert !slot[s].ended "request ended twice";
            slot[s].ended := true;
            tag[t].armed := false;
          endif;
        endif;
        rx_active := false;
        undefine rx_req;
        undefine rx_tag;
        undefine rx_first;
        undefine rx_count;
        undefine rx_beat;
        undefine rx_ok;
      endif;
    endif;

    -- expiry after acceptance
    if expire != TAGS then
      t := expire;
      if tag[t].st = TS_BUSY & tag[t].armed then
        s := tag[t].slot;
        cover "expiry with a release pending" tag[t].pend;
        assert !slot[s].ended "request ended twice";
        slot[s].ended := true;
        fail_lines(s, false);
        undefine tag[t];
        tag[t].st := TS_QUAR;
        expired := true;
      endif;
    endif;

    -- flush after expiry
    if flush then
      cover "flush during an RX TLP" rx_active;
      cover "flush with a release pending" exists u : tag_t do tag[u].st = TS_BUSY & tag[u].pend end;
      cover "link down ends a dry pool with reads waiting"
        trigger = TRIG_OFF & was_dry & reqs_left > 0;

      -- A due flush or the link down that ends a dry pool does not spend the
      -- run's one fault, because the trigger or the dry pool forces it.
      if !contain_due & !was_dry then
        flush_left := false;
      endif;
      contained := true;
      for u : tag_t do
        if tag[u].st = TS_BUSY then
          s := tag[u].slot;
          slot[s].ended := true;
          leave_tag(u);
        endif;
      end;
      for o : slot_t do
        if slot[o].busy then
          assert slot[o].ended "flushed read left without an end";
          fail_lines(o, true);
        endif;
      end;
    endif;

    -- fence
    if fence != TAGS then
      if tag[fence].st = TS_BUSY & tag[fence].pend then
        tag[fence].met := true;
      endif;
    endif;

    -- link down and up, device reset, RX TLP in progress lost
    if relink then
      contained := false;
      rx_active := false;
      undefine rx_req;
      undefine rx_tag;
      undefine rx_first;
      undefine rx_count;
      undefine rx_beat;
      undefine rx_ok;
      for u : tag_t do
        if tag[u].st = TS_QUAR then
          cover "timed-out value returns at link down" true;
          join_free(u);
        endif;
      end;
      for r : req_t do
        undefine dev[r];
        dev[r].open := false;
      end;
    endif;

    -- held values join once no RX TLP is in progress
    if !rx_active then
      for u : tag_t do
        if tag[u].st = TS_HOLD then
          join_free(u);
        endif;
      end;
    endif;

    -- R output register load, fed from the release stage
    if !r_valid then
      for o : slot_t do
        if oldest_slot(o) & !r_valid then
          if slot[o].lines[slot[o].returned].valid then
            if !slot[o].lines[slot[o].returned].err then
              assert !contained "completion data reached R after containment";
            endif;
            r_valid := true;
            r_slot := o;
          endif;
        endif;
      end;
    endif;

    -- host stall on entry to a dry pool
    stall := pool_dry() & !was_dry;
    cover "host stall contains the port" stall & trigger = TRIG_FATAL_ONLY & !contained;
    cover "host stall with the trigger off" stall & trigger = TRIG_OFF;
    contain_due := !contained
                 & ((trigger = TRIG_ANY_UNCOR & expired) | (trigger != TRIG_OFF & stall));
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "free list holds exactly the free tags"
  (forall t : tag_t do
     (tag[t].st = TS_FREE)
     = (exists i : tag_t do i < free_n & free_list[i] = t end)
   end)
  & (forall i : tag_t do
       forall j : tag_t do
         !(i < j & j < free_n) | free_list[i] != free_list[j]
       end
     end);

invariant "busy tag owns a busy read"
  forall t : tag_t do
    tag[t].st != TS_BUSY
    | (slot[tag[t].slot].busy & slot[tag[t].slot].tag = t)
  end;

invariant "one busy tag per read"
  forall t : tag_t do
    forall u : tag_t do
      !(t < u & tag[t].st = TS_BUSY & tag[u].st = TS_BUSY) | tag[t].slot != tag[u].slot
    end
  end;

-- The device may still be about to answer a request that ended. Its
-- completion must then find no live value that another request took.
invariant "a live tag value serves only its own request"
  (forall r : req_t do
     !(dev[r].open & tag[dev[r].tag].st = TS_BUSY)
     | slot[tag[dev[r].tag].slot].req = r
   end)
  & (!(rx_active & tag[rx_tag].st = TS_BUSY)
     | slot[tag[rx_tag].slot].req = rx_req);

invariant "a written ring line holds its own read's data"
  forall s : slot_t do
    forall l : line_t do
      !(slot[s].busy & slot[s].lines[l].filled)
      | slot[s].lines[l].data = slot[s].req
    end
  end;

function settled() : boolean;
begin
  return reqs_left = 0
       & (forall s : slot_t do !slot[s].busy end)
       & (forall t : tag_t do tag[t].st != TS_BUSY end);
end;

-- A settled run may idle. Every other cycle that changes the state moves
-- the run forward, so a state whose cycles all leave it unchanged is a
-- deadlock.
rule "idle"
  settled()
==>
begin
  idle_phase := !idle_phase;
end;
