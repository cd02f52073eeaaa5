-- Ordered indexed and fault-only-first accesses

const
  NUM_ELEMS: 2;
  NO_FAULT: 2;
  -- Checks that can be switched off to show what each one guards
  ORDERED_LOAD_WAIT: true;
  ORDERED_STORE_WAIT: true;
  FOF_HOLD: true;
  FOF_STOP_AT_FAULT: true;

type
  elem_t: 0..NUM_ELEMS-1;
  fault_t: 0..NO_FAULT;
  vl_t: 0..NUM_ELEMS;
  ver_t: 0..2;
  kind_t: enum { ORD_LOAD, ORD_STORE, FOF_LOAD };
  estate_t: enum { E_NONE, E_OK, E_SENT, E_PERFORMED, E_BACK, E_DONE };
  ystate_t: enum { Y_NONE, Y_DISPATCHED, Y_DISCARDED };

var
  -- Program
  kind: kind_t;
  fault_at: fault_t;

  -- Access, element i on block i of its own page
  el: array [elem_t] of estate_t;
  seen: array [elem_t] of ver_t;
  next_xlate: 0..NUM_ELEMS;
  faulted: boolean;
  reported: boolean;
  trapped: boolean;
  vl: vl_t;

  -- Younger instruction that reads vl at dispatch
  y: ystate_t;
  y_vl: vl_t;

  -- Memory and the other agent
  mem: array [elem_t] of ver_t;
  agent_step: 0..2;
  observed: array [elem_t] of ver_t;

-- Elements below the fault are accessed, and so are all of them without one
function below_fault(i: elem_t): boolean;
begin
  return !faulted | i < fault_at;
end;

ruleset k: kind_t; f: fault_t do
  startstate "program"
  begin
    kind := k;
    fault_at := f;
    for i: elem_t do
      el[i] := E_NONE;
      undefine seen[i];
      mem[i] := 0;
      undefine observed[i];
    end;
    next_xlate := 0;
    faulted := false;
    reported := false;
    trapped := false;
    vl := NUM_ELEMS;
    y := Y_NONE;
    undefine y_vl;
    agent_step := 0;
  end;
end;

-- Dispatch ---------------------------------------------------------------------

rule "dispatch the younger instruction"
  y = Y_NONE
  & !(FOF_HOLD & kind = FOF_LOAD & !reported)
==>
begin
  y := Y_DISPATCHED;
  y_vl := vl;
end;

-- Translation in element order, one lookup per step --------------------------

rule "translate"
  !faulted & next_xlate < NUM_ELEMS
==>
begin
  if next_xlate = fault_at then
    faulted := true;
  else
    el[next_xlate] := E_OK;
  end;
  next_xlate := next_xlate + 1;
end;

-- A fault at element 0 traps. A fault-only-first load that faults later is reported clean
-- with vl trimmed to the faulting element.
rule "report"
  !reported & (faulted | next_xlate = NUM_ELEMS)
==>
begin
  reported := true;
  if faulted & (kind != FOF_LOAD | fault_at = 0) then
    trapped := true;
    if y = Y_DISPATCHED then y := Y_DISCARDED; end;
  elsif faulted then
    vl := fault_at;
    assert y != Y_DISPATCHED | y_vl = vl "younger instruction used the untrimmed vl";
  end;
end;

-- Memory requests --------------------------------------------------------------

ruleset i: elem_t do
  rule "send request"
    el[i] = E_OK
    & !((kind = ORD_LOAD & ORDERED_LOAD_WAIT | kind = ORD_STORE & ORDERED_STORE_WAIT)
        & i > 0 & el[i - 1] != E_BACK & el[i - 1] != E_DONE)
  ==>
  begin
    el[i] := E_SENT;
  end;

  -- The memory performs requests of different IDs in any order
  rule "memory performs the request"
    el[i] = E_SENT
  ==>
  begin
    if kind = ORD_STORE then
      mem[i] := 2;
    else
      seen[i] := mem[i];
    end;
    el[i] := E_PERFORMED;
  end;

  rule "response returns"
    el[i] = E_PERFORMED
  ==>
  begin
    el[i] := (kind = ORD_STORE) ? E_DONE : E_BACK;
  end;

  -- Lane writes go in element order and stop at the fault
  rule "write the element to the lanes"
    kind != ORD_STORE
    & (el[i] = E_BACK | !FOF_STOP_AT_FAULT & kind = FOF_LOAD & faulted & i >= fault_at
       & el[i] = E_NONE)
    & (i = 0 | el[i - 1] = E_DONE | el[i - 1] = E_NONE)
  ==>
  begin
    assert i < vl | !reported "element at or past the trimmed vl written";
    assert below_fault(i) "element at or past the fault written";
    el[i] := E_DONE;
  end;
end;

-- The other agent --------------------------------------------------------------

-- For loads it writes block 1 and then block 0, so an ordered load that sees the new block 0
-- must see the new block 1. For stores it reads block 1 and then block 0.
rule "agent step"
  agent_step < 2
==>
begin
  if kind = ORD_STORE then
    observed[1 - agent_step] := mem[1 - agent_step];
  elsif kind = ORD_LOAD then
    mem[1 - agent_step] := 1;
  end;
  agent_step := agent_step + 1;
end;

-- End of the program -----------------------------------------------------------

rule "quiescent"
  reported & agent_step = 2
  & (y = Y_DISPATCHED | y = Y_DISCARDED)
  & forall i: elem_t do !below_fault(i) | el[i] = E_DONE end
==>
begin
end;

-- Invariants -------------------------------------------------------------------

invariant "ordered load observes the other agent's writes in order"
  kind = ORD_LOAD & el[0] = E_DONE & el[1] = E_DONE & seen[0] = 1 -> seen[1] = 1;

invariant "ordered store becomes visible in element order"
  kind = ORD_STORE & agent_step = 2 & observed[1] = 2 -> observed[0] = 2;

invariant "elements at or past the fault never reach memory"
  forall i: elem_t do
    faulted & i >= fault_at -> el[i] = E_NONE
  end;

invariant "a trap is reported exactly at element 0 of a fault-only-first load"
  kind = FOF_LOAD & trapped -> fault_at = 0;
