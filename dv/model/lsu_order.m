-- LSU ordering, trap and flush protocol

const
  NUM_INSNS: 2;
  NUM_BLOCKS: 3;
  NUM_SLOTS: 2;
  TLB_DEPTH: 2;
  -- Checks that can be switched off to show what each one guards
  WAIT_SAME_BLOCK_READ: true;
  WAIT_OLDER_STORE: true;
  WAIT_OLDER_LOAD: true;
  DRAIN_DISCARDED_READS: true;

type
  insn_t: 0..NUM_INSNS-1;
  gen_t: 0..1;
  key_t: 0..3;
  half_t: 0..1;
  block_t: 0..NUM_BLOCKS-1;
  slot_t: 0..NUM_SLOTS-1;
  kind_t: enum { LOAD, STORE };
  ver_t: 0..7;
  writer_t: 0..5;
  bstate_t: enum { B_NONE, B_OK, B_SLOT, B_SKIP, B_SENT, B_BACK, B_WSENT, B_DONE };
  dstate_t: enum { D_NONE, D_ISSUED, D_CLEAN, D_TRAP, D_DISCARDED };
  mode_t: enum { M_RUN, M_TRAPPED, M_WAIT_FLUSH };

  value_t: record
    writer: writer_t;
    ver: ver_t;
  end;

  entry_t: record
    valid: boolean;
    kind: kind_t;
    first: half_t;
    next_xlate: 0..2;
    faulted: boolean;
    fault_half: half_t;
    reported: boolean;
    discarded: boolean;
    blk: array [half_t] of bstate_t;
    slot: array [half_t] of slot_t;
    data: array [half_t] of value_t;
    wver: array [half_t] of ver_t;
  end;

  lookup_t: record
    key: key_t;
    half: half_t;
    answered: boolean;
  end;

var
  -- Program
  kind: array [insn_t] of kind_t;
  start: array [insn_t] of 0..1;
  fault_insn: 0..NUM_INSNS;
  fault_at: half_t;

  -- Dispatch and core
  dstate: array [key_t] of dstate_t;
  mode: mode_t;
  next_issue: 0..NUM_INSNS;
  gen: gen_t;
  trap_key: key_t;
  resume_half: half_t;
  other_written: boolean;

  -- LSU
  e: array [key_t] of entry_t;
  slot_busy: array [slot_t] of boolean;
  slot_key: array [slot_t] of key_t;
  slot_half: array [slot_t] of half_t;
  slot_head: slot_t;
  slot_tail: slot_t;
  slot_send: slot_t;
  slot_count: 0..NUM_SLOTS;
  slot_unsent: 0..NUM_SLOTS;
  wslot_busy: boolean;
  wslot_key: key_t;
  wslot_half: half_t;
  tlb: array [0..TLB_DEPTH-1] of lookup_t;
  tlb_count: 0..TLB_DEPTH;

  -- AXI channels, at most one message per ID
  ar_pending: array [slot_t] of boolean;
  ar_block: array [slot_t] of block_t;
  r_pending: array [slot_t] of boolean;
  r_data: array [slot_t] of value_t;
  aw_pending: boolean;
  aw_block: block_t;
  aw_key: key_t;
  b_pending: boolean;

  -- Memory
  mem: array [block_t] of value_t;

function insn_of(k: key_t): insn_t;
begin
  return k % NUM_INSNS;
end;

function gen_of(k: key_t): gen_t;
begin
  return k / NUM_INSNS;
end;

function block_of(k: key_t; h: half_t): block_t;
begin
  return start[insn_of(k)] + h;
end;

-- Half h of entry k is accessed unless it lies below vstart or past a fault
function accessed(k: key_t; h: half_t): boolean;
begin
  return e[k].valid & !e[k].discarded & h >= e[k].first
         & !(e[k].faulted & h >= e[k].fault_half);
end;

-- Dispatch's permission: every older instruction of the stream reported clean
function permit(k: key_t): boolean;
begin
  for j: key_t do
    if j < k then
      if dstate[j] = D_ISSUED then return false; end;
      if dstate[j] = D_TRAP & gen_of(j) = gen_of(k) then return false; end;
    end;
  end;
  return true;
end;

function slot_next(s: slot_t): slot_t;
begin
  return (s + 1) % NUM_SLOTS;
end;

-- Oldest load half that still needs a read slot, in program order
function alloc_ready(k: key_t; h: half_t): boolean;
begin
  if !(accessed(k, h) & e[k].kind = LOAD & e[k].blk[h] = B_OK) then return false; end;
  for j: key_t do
    for g: half_t do
      if (j < k | (j = k & g < h)) & accessed(j, g) & e[j].kind = LOAD
         & (e[j].blk[g] = B_NONE | e[j].blk[g] = B_OK) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Check a load value when it is written to the register file
procedure check_load(k: key_t; h: half_t);
var v: value_t;
begin
  v := e[k].data[h];
  if v.writer < 4 then
    assert v.writer < k "load returned a younger store's data";
    assert !e[v.writer].discarded "load returned a discarded store's data";
  end;
  for j: key_t do
    for g: half_t do
      if j != k & e[j].valid & !e[j].discarded & block_of(j, g) = block_of(k, h) then
        if j < k & e[j].kind = STORE & accessed(j, g) then
          assert e[j].blk[g] = B_DONE "load read before an older store's write response";
          assert e[j].wver[g] <= v.ver "load returned data older than an older store";
        end;
        if e[j].kind = LOAD & e[j].blk[g] = B_DONE then
          if j < k then
            assert e[j].data[g].ver <= v.ver "same-address loads saw writes in reverse order";
          else
            assert v.ver <= e[j].data[g].ver "same-address loads saw writes in reverse order";
          end;
        end;
      end;
    end;
  end;
end;

ruleset k0: kind_t; k1: kind_t; s1: 0..1; fi: 0..NUM_INSNS; fh: half_t do
  startstate "program"
  begin
    kind[0] := k0;
    kind[1] := k1;
    start[0] := 0;
    start[1] := s1;
    fault_insn := fi;
    fault_at := fh;
    for k: key_t do
      dstate[k] := D_NONE;
      undefine e[k];
      e[k].valid := false;
    end;
    mode := M_RUN;
    next_issue := 0;
    gen := 0;
    undefine trap_key;
    undefine resume_half;
    other_written := false;
    for s: slot_t do
      slot_busy[s] := false;
      undefine slot_key[s];
      undefine slot_half[s];
      ar_pending[s] := false;
      undefine ar_block[s];
      r_pending[s] := false;
      undefine r_data[s];
    end;
    slot_head := 0;
    slot_tail := 0;
    slot_send := 0;
    slot_count := 0;
    slot_unsent := 0;
    wslot_busy := false;
    undefine wslot_key;
    undefine wslot_half;
    undefine tlb;
    tlb_count := 0;
    aw_pending := false;
    undefine aw_block;
    undefine aw_key;
    b_pending := false;
    for b: block_t do
      mem[b].writer := 4;
      mem[b].ver := 0;
    end;
  end;
end;

-- Core and dispatch ----------------------------------------------------------

rule "issue"
  mode = M_RUN & next_issue < NUM_INSNS
==>
var k: key_t;
begin
  k := gen * NUM_INSNS + next_issue;
  dstate[k] := D_ISSUED;
  e[k].valid := true;
  e[k].kind := kind[next_issue];
  e[k].first := (gen = 1 & k = trap_key + NUM_INSNS) ? resume_half : 0;
  e[k].next_xlate := e[k].first;
  e[k].faulted := false;
  e[k].reported := false;
  e[k].discarded := false;
  for h: half_t do
    e[k].blk[h] := (h < e[k].first) ? B_SKIP : B_NONE;
  end;
  next_issue := next_issue + 1;
end;

rule "discard younger than the trap"
  mode = M_TRAPPED
==>
begin
  for k: key_t do
    if k > trap_key & (dstate[k] = D_ISSUED | dstate[k] = D_CLEAN) then
      dstate[k] := D_DISCARDED;
      e[k].discarded := true;
    end;
  end;
  mode := M_WAIT_FLUSH;
end;

rule "flush and resume"
  mode = M_WAIT_FLUSH & gen = 0
==>
begin
  gen := 1;
  next_issue := insn_of(trap_key);
  resume_half := e[trap_key].fault_half;
  mode := M_RUN;
end;

rule "other agent writes block 1"
  !other_written
==>
begin
  mem[1].ver := mem[1].ver + 1;
  mem[1].writer := 5;
  other_written := true;
end;

-- Translation ----------------------------------------------------------------

ruleset k: key_t do
  rule "translation request"
    e[k].valid & !e[k].discarded & !e[k].faulted & e[k].next_xlate < 2
    & tlb_count < TLB_DEPTH
    & forall j: key_t do
        j < k -> !e[j].valid | e[j].discarded | e[j].faulted | e[j].next_xlate = 2
      end
  ==>
  begin
    tlb[tlb_count].key := k;
    tlb[tlb_count].half := e[k].next_xlate;
    tlb[tlb_count].answered := false;
    tlb_count := tlb_count + 1;
    e[k].next_xlate := e[k].next_xlate + 1;
  end;
end;

ruleset i: 0..TLB_DEPTH-1 do
  rule "TLB answers in order"
    i < tlb_count & !tlb[i].answered & (i = 0 | tlb[0].answered)
  ==>
  begin
    tlb[i].answered := true;
  end;
end;

rule "translation response"
  tlb_count > 0 & tlb[0].answered
==>
var k: key_t;
    h: half_t;
begin
  k := tlb[0].key;
  h := tlb[0].half;
  assert e[k].valid "translation response for a freed entry";
  if !e[k].discarded & !e[k].faulted then
    if gen_of(k) = 0 & insn_of(k) = fault_insn & h = fault_at then
      e[k].faulted := true;
      e[k].fault_half := h;
    else
      assert e[k].blk[h] = B_NONE "translation response for a translated half";
      e[k].blk[h] := B_OK;
    end;
  end;
  for i: 0..TLB_DEPTH-2 do
    tlb[i] := tlb[i + 1];
  end;
  undefine tlb[TLB_DEPTH - 1];
  tlb_count := tlb_count - 1;
end;

-- Reports are in program order and reach dispatch in the cycle they leave
ruleset k: key_t do
  rule "report"
    e[k].valid & !e[k].discarded & !e[k].reported
    & (e[k].faulted | forall h: half_t do h < e[k].first | e[k].blk[h] != B_NONE end)
    & forall j: key_t do j < k -> !e[j].valid | e[j].discarded | e[j].reported end
  ==>
  begin
    e[k].reported := true;
    if mode != M_RUN & k > trap_key then
      -- dispatch drops reports of entries it is about to discard
    elsif dstate[k] = D_ISSUED then
      if e[k].faulted then
        dstate[k] := D_TRAP;
        mode := M_TRAPPED;
        trap_key := k;
      else
        dstate[k] := D_CLEAN;
      end;
    else
      error "report that dispatch does not expect";
    end;
  end;
end;

-- Loads ------------------------------------------------------------------------

ruleset k: key_t; h: half_t do
  rule "allocate read slot"
    slot_count < NUM_SLOTS & alloc_ready(k, h)
  ==>
  begin
    assert !slot_busy[slot_tail] "read slot allocated twice";
    slot_busy[slot_tail] := true;
    slot_key[slot_tail] := k;
    slot_half[slot_tail] := h;
    e[k].slot[h] := slot_tail;
    e[k].blk[h] := B_SLOT;
    slot_tail := slot_next(slot_tail);
    slot_count := slot_count + 1;
    slot_unsent := slot_unsent + 1;
  end;
end;

rule "send read"
  slot_unsent > 0
  & !e[slot_key[slot_send]].discarded
  & !(WAIT_OLDER_STORE & exists j: key_t do exists g: half_t do
        j < slot_key[slot_send] & accessed(j, g) & e[j].kind = STORE
        & block_of(j, g) = block_of(slot_key[slot_send], slot_half[slot_send])
        & (e[j].blk[g] = B_OK | e[j].blk[g] = B_WSENT)
      end end)
  & !(WAIT_SAME_BLOCK_READ & exists s: slot_t do
        slot_busy[s] & e[slot_key[s]].blk[slot_half[s]] = B_SENT
        & block_of(slot_key[s], slot_half[s])
          = block_of(slot_key[slot_send], slot_half[slot_send])
      end)
==>
var k: key_t;
    h: half_t;
begin
  k := slot_key[slot_send];
  h := slot_half[slot_send];
  assert !ar_pending[slot_send] & !r_pending[slot_send] "ARID reused while in flight";
  ar_pending[slot_send] := true;
  ar_block[slot_send] := block_of(k, h);
  e[k].blk[h] := B_SENT;
  slot_send := slot_next(slot_send);
  slot_unsent := slot_unsent - 1;
end;

rule "skip read of a discarded load"
  slot_unsent > 0 & e[slot_key[slot_send]].discarded
==>
begin
  e[slot_key[slot_send]].blk[slot_half[slot_send]] := B_SKIP;
  slot_send := slot_next(slot_send);
  slot_unsent := slot_unsent - 1;
end;

ruleset s: slot_t do
  rule "memory answers a read"
    ar_pending[s]
  ==>
  begin
    r_data[s] := mem[ar_block[s]];
    r_pending[s] := true;
    ar_pending[s] := false;
    undefine ar_block[s];
  end;

  rule "read data returns"
    r_pending[s]
  ==>
  begin
    assert slot_busy[s] & e[slot_key[s]].blk[slot_half[s]] = B_SENT
      "read data for an ID without an outstanding read";
    e[slot_key[s]].data[slot_half[s]] := r_data[s];
    e[slot_key[s]].blk[slot_half[s]] := B_BACK;
    r_pending[s] := false;
    undefine r_data[s];
  end;
end;

-- Lane writes go in EG order and need permission
ruleset k: key_t; h: half_t do
  rule "write load data to the lanes"
    e[k].valid & !e[k].discarded & e[k].kind = LOAD & e[k].blk[h] = B_BACK & permit(k)
    & (h = 0 | e[k].blk[0] = B_DONE | e[k].blk[0] = B_SKIP)
  ==>
  begin
    check_load(k, h);
    e[k].blk[h] := B_DONE;
  end;
end;

rule "free read slot"
  slot_count > 0
  & (e[slot_key[slot_head]].blk[slot_half[slot_head]] = B_DONE
     | e[slot_key[slot_head]].discarded
       & (e[slot_key[slot_head]].blk[slot_half[slot_head]] = B_SKIP
          | e[slot_key[slot_head]].blk[slot_half[slot_head]] = B_BACK
          | !DRAIN_DISCARDED_READS
            & e[slot_key[slot_head]].blk[slot_half[slot_head]] = B_SENT))
==>
begin
  slot_busy[slot_head] := false;
  undefine slot_key[slot_head];
  undefine slot_half[slot_head];
  slot_head := slot_next(slot_head);
  slot_count := slot_count - 1;
end;

-- Stores -----------------------------------------------------------------------

ruleset k: key_t; h: half_t do
  rule "send write"
    e[k].valid & !e[k].discarded & e[k].kind = STORE & e[k].blk[h] = B_OK & permit(k)
    & !wslot_busy & (h = 0 | e[k].blk[0] = B_DONE | e[k].blk[0] = B_SKIP)
    & !(WAIT_OLDER_LOAD & exists j: key_t do exists g: half_t do
          j < k & accessed(j, g) & e[j].kind = LOAD & block_of(j, g) = block_of(k, h)
          & (e[j].blk[g] = B_OK | e[j].blk[g] = B_SLOT | e[j].blk[g] = B_SENT)
        end end)
  ==>
  begin
    wslot_busy := true;
    wslot_key := k;
    wslot_half := h;
    aw_pending := true;
    aw_block := block_of(k, h);
    aw_key := k;
    e[k].blk[h] := B_WSENT;
  end;
end;

rule "memory takes a write"
  aw_pending
==>
begin
  mem[aw_block].ver := mem[aw_block].ver + 1;
  mem[aw_block].writer := aw_key;
  e[aw_key].wver[wslot_half] := mem[aw_block].ver;
  aw_pending := false;
  undefine aw_block;
  undefine aw_key;
  b_pending := true;
end;

rule "write response returns"
  b_pending
==>
begin
  assert wslot_busy & e[wslot_key].blk[wslot_half] = B_WSENT
    "write response without an outstanding write";
  e[wslot_key].blk[wslot_half] := B_DONE;
  wslot_busy := false;
  undefine wslot_key;
  undefine wslot_half;
  b_pending := false;
end;

-- End of the program -----------------------------------------------------------

rule "quiescent"
  mode = M_RUN & next_issue = NUM_INSNS & tlb_count = 0 & slot_count = 0 & !wslot_busy
  & !aw_pending & !b_pending
  & forall k: key_t do
      e[k].valid -> e[k].discarded
        | e[k].reported & forall h: half_t do !accessed(k, h) | e[k].blk[h] = B_DONE end
    end
==>
begin
end;

-- Invariants -------------------------------------------------------------------

invariant "no store leaves before every older outcome is reported"
  forall k: key_t do forall h: half_t do
    e[k].valid & e[k].kind = STORE & (e[k].blk[h] = B_WSENT | e[k].blk[h] = B_DONE)
    -> forall j: key_t do j < k -> dstate[j] != D_ISSUED end
  end end;

invariant "discarded stores never write"
  forall k: key_t do forall h: half_t do
    e[k].valid & e[k].discarded & e[k].kind = STORE -> e[k].blk[h] != B_WSENT
  end end;

invariant "read slot table matches the ring"
  slot_count = (forall s: slot_t do slot_busy[s] end ? NUM_SLOTS
                : (exists s: slot_t do slot_busy[s] end ? 1 : 0));

invariant "one outstanding write at most"
  (aw_pending | b_pending) -> wslot_busy;
