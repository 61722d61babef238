-- ============================================================================
-- opk_store_hold.m  Cycle model of the dual-mode store-hold pipeline
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  ENTRIES    : 3;
  HIGH_WATER : 2;
  EPOCH_LEN  : 3;
  PIPE_DEPTH : 1;
  NORMAL     : 1;
  DEVICE     : 1;
  NO_RETURN  : 1;

type
  entry_t : 0..ENTRIES-1;
  used_t  : 0..ENTRIES;
  word_t  : 0..DEVICE;
  nword_t : 0..NORMAL-1;
  data_t  : 0..1;
  id_t    : 0..1;
  rid_t   : 0..0;
  pipe_t  : 0..PIPE_DEPTH-1;
  pfill_t : 0..PIPE_DEPTH;
  count_t : 0..EPOCH_LEN;

  entry_st_t : enum {HELD, RELEASED, ISSUED, DONE};
  close_t    : enum {CL_NONE, CL_WINDOW, CL_DRAIN, CL_HALTED};
  dread_t    : enum {DR_NONE, DR_HELD, DR_DRAIN, DR_ISSUED, DR_RETIRED};

  -- one core operation per cycle, decoded by the helpers below
  op_kind_t : enum {OP_NONE, OP_STORE, OP_LOAD, OP_DSTORE, OP_DLOAD};

  -- read returning this cycle
  rret_t : 0..1;

  entry_r : record
    st       : entry_st_t;
    word     : word_t;
    data     : data_t;
    id       : id_t;
    verified : boolean;
  end;

  read_r : record
    valid   : boolean;
    word    : word_t;
    snap    : array [entry_t] of boolean;
    data    : data_t;
    expect  : data_t;
    dropped : boolean;
  end;

  stall_r : record
    valid : boolean;
    word  : word_t;
    data  : data_t;
    id    : id_t;
  end;

  hold_r : record
    entry : array [entry_t] of entry_r;
    used  : used_t;
    read  : array [rid_t] of read_r;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  -- store-hold buffer and outstanding reads
  hold : hold_r;

  -- retired store waiting for AW ready
  stall : stall_r;

  -- retire slots not yet decided, oldest first (true is a mismatch)
  pipe      : array [pipe_t] of boolean;
  pipe_fill : pfill_t;

  -- epoch close and device read bracket
  close_st    : close_t;
  epoch_count : count_t;
  dread       : dread_t;
  dread_id    : rid_t;
  safe        : boolean;

  -- memory behind the voted port
  mem        : array [word_t] of data_t;
  dev_parity : boolean;

  -- sequential reference, not part of the design
  ref             : array [word_t] of data_t;
  ref_dev_parity  : boolean;
  ckpt            : array [word_t] of data_t;
  ckpt_dev_parity : boolean;
  tainting        : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function held_count() : used_t;
var n : used_t;
begin
  n := 0;
  for i : entry_t do
    if i < hold.used & hold.entry[i].st = HELD then n := n + 1; endif;
  endfor;
  return n;
end;

-- an older write to the same word still owes its response
function older_same_word_open(h : hold_r; i : entry_t) : boolean;
begin
  for j : entry_t do
    if j < i & h.entry[j].word = h.entry[i].word &
       (h.entry[j].st = ISSUED | h.entry[j].st = RELEASED) then
      return true;
    endif;
  endfor;
  return false;
end;

function older_open(h : hold_r; i : entry_t) : boolean;
begin
  for j : entry_t do
    if j < i & h.entry[j].st != DONE then return true; endif;
  endfor;
  return false;
end;

function snapped(h : hold_r; i : entry_t) : boolean;
begin
  return exists r : rid_t do h.read[r].valid & h.read[r].snap[i] end;
end;

function word_pending(w : word_t) : boolean;
begin
  return exists i : entry_t do
    i < hold.used & hold.entry[i].word = w & hold.entry[i].st != DONE end;
end;

function free_rid() : boolean;
begin
  return exists r : rid_t do !hold.read[r].valid end;
end;

function quiet() : boolean;
begin
  return hold.used = 0 & !stall.valid & pipe_fill = 0 & close_st = CL_NONE &
         dread = DR_NONE &
         (forall r : rid_t do !hold.read[r].valid end);
end;

procedure clear_read(r : rid_t);
begin
  hold.read[r].valid := false;
  undefine hold.read[r].word;
  for i : entry_t do
    hold.read[r].snap[i] := false;
  endfor;
  undefine hold.read[r].data;
  undefine hold.read[r].expect;
  hold.read[r].dropped := false;
end;

procedure reset_all();
begin
  for i : entry_t do
    undefine hold.entry[i];
  endfor;
  hold.used := 0;
  for r : rid_t do
    clear_read(r);
  endfor;
  stall.valid := false;
  undefine stall.word;
  undefine stall.data;
  undefine stall.id;
  for p : pipe_t do
    undefine pipe[p];
  endfor;
  pipe_fill := 0;
  close_st := CL_NONE;
  epoch_count := 0;
  dread := DR_NONE;
  undefine dread_id;
  safe := false;
  for w : word_t do
    mem[w] := 0;
    ref[w] := 0;
    ckpt[w] := 0;
  endfor;
  dev_parity := false;
  ref_dev_parity := false;
  ckpt_dev_parity := false;
  tainting := false;
end;

procedure go_safe();
begin
  for i : entry_t do
    undefine hold.entry[i];
  endfor;
  hold.used := 0;
  for r : rid_t do
    clear_read(r);
  endfor;
  stall.valid := false;
  undefine stall.word;
  undefine stall.data;
  undefine stall.id;
  for p : pipe_t do
    undefine pipe[p];
  endfor;
  pipe_fill := 0;
  close_st := CL_NONE;
  epoch_count := 0;
  dread := DR_NONE;
  undefine dread_id;
  tainting := false;
  safe := true;
  undefine mem;
  undefine ref;
  undefine ckpt;
  undefine dev_parity;
  undefine ref_dev_parity;
  undefine ckpt_dev_parity;
end;

procedure push_slot(bad : boolean);
begin
  assert pipe_fill < PIPE_DEPTH "decision pipe overflow";
  pipe[pipe_fill] := bad;
  pipe_fill := pipe_fill + 1;
  if bad then tainting := true; endif;
end;

procedure pop_slot();
begin
  for p : pipe_t do
    if p < PIPE_DEPTH - 1 then
      if p + 1 < pipe_fill then
        pipe[p] := pipe[p + 1];
      else
        undefine pipe[p];
      endif;
    endif;
  endfor;
  undefine pipe[PIPE_DEPTH - 1];
  pipe_fill := pipe_fill - 1;
end;

-- Discard every unreleased entry and the stalled store, drop outstanding
-- reads and restart from the checkpoint. Unreleased entries are always
-- the youngest, so the buffer is cut at its tail.
procedure rollback();
var keep : used_t;
begin
  keep := 0;
  for i : entry_t do
    if i < hold.used then
      if hold.entry[i].st = HELD then
        undefine hold.entry[i];
      else
        assert keep = i "released entry younger than a held one";
        keep := keep + 1;
      endif;
    endif;
  endfor;
  hold.used := keep;
  if dread = DR_HELD then
    -- never issued, so it simply goes
    clear_read(dread_id);
  endif;
  for r : rid_t do
    if hold.read[r].valid then
      hold.read[r].dropped := true;
      for i : entry_t do
        hold.read[r].snap[i] := false;
      endfor;
      undefine hold.read[r].expect;
    endif;
  endfor;
  stall.valid := false;
  undefine stall.word;
  undefine stall.data;
  undefine stall.id;
  for p : pipe_t do
    undefine pipe[p];
  endfor;
  pipe_fill := 0;
  close_st := CL_NONE;
  epoch_count := 0;
  dread := DR_NONE;
  undefine dread_id;
  ref := ckpt;
  ref_dev_parity := ckpt_dev_parity;
  tainting := false;
end;

-- append a held write from an agreed slot
procedure append(w : word_t; d : data_t; id : id_t);
begin
  assert hold.used < ENTRIES "store-hold overflow";
  hold.entry[hold.used].st := HELD;
  hold.entry[hold.used].word := w;
  hold.entry[hold.used].data := d;
  hold.entry[hold.used].id := id;
  hold.entry[hold.used].verified := false;
  hold.used := hold.used + 1;
  ref[w] := d;
  if w = DEVICE then
    ref_dev_parity := !ref_dev_parity;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  reset_all();
end;

-- ----------------------------------------------------------------------------
-- Memory behind the voted port
-- ----------------------------------------------------------------------------

-- Responses come back in any order across IDs and in order within one.
-- The write takes effect in memory when its response is given.
ruleset id : id_t do
  rule "write response"
    !safe & exists i : entry_t do i < hold.used & hold.entry[i].st = ISSUED &
                                  hold.entry[i].id = id end
  ==>
  var found : boolean;
  begin
    found := false;
    for i : entry_t do
      if !found & i < hold.used & hold.entry[i].st = ISSUED &
         hold.entry[i].id = id then
        found := true;
        assert !older_same_word_open(hold, i) "writes to one word out of order";
        mem[hold.entry[i].word] := hold.entry[i].data;
        if hold.entry[i].word = DEVICE then
          dev_parity := !dev_parity;
        endif;
        hold.entry[i].st := DONE;
      endif;
    endfor;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- One clock cycle of the block
-- ----------------------------------------------------------------------------

ruleset kind : op_kind_t; w : nword_t; d : data_t; id : id_t;
        bad : boolean; ret : rret_t do

rule "cycle"
  !safe &

  -- canonical inputs only
  (bad -> (kind = OP_STORE | kind = OP_DSTORE | kind = OP_LOAD |
           (ret != NO_RETURN & dread != DR_NONE & dread_id = ret))) &
  (kind = OP_STORE | (id = 0 & (kind = OP_DSTORE | d = 0))) &
  (ret = NO_RETURN | (hold.read[ret].valid &
                      (dread = DR_NONE | dread = DR_ISSUED | dread_id != ret))) &

  -- the core presents nothing new while stalled, halting or in a device read
  (kind = OP_NONE |
   (!stall.valid & dread = DR_NONE &
    (close_st = CL_NONE | close_st = CL_WINDOW) &
    TRUE))
==>
var pre    : hold_r;
var issued : boolean;
var r      : rid_t;
var v      : data_t;
var found  : boolean;
var freed  : boolean;
var rb     : boolean;
var dread_slot : boolean;
begin
  pre := hold;
  rb := false;
  dread_slot := false;

  -- Read data returns and is merged in the second stage. Memory is
  -- sampled when the read reaches it, the earliest point, because older
  -- writes still in flight then are exactly what the snapshot must cover.
  if ret != NO_RETURN then
    r := ret;
    if pre.read[r].valid then
      if !pre.read[r].dropped then
        v := pre.read[r].data;
        for i : entry_t do
          if pre.read[r].snap[i] then
            assert i < pre.used "snapshot of a freed entry";
            v := pre.entry[i].data;
          endif;
        endfor;
        assert v = pre.read[r].expect "read returned a value sequential memory never held";
        if dread != DR_NONE & dread_id = r then
          dread := DR_RETIRED;
          dread_slot := true;
        endif;
      endif;
      clear_read(r);
    endif;
  endif;

  -- Close and bracket see only slots decided in earlier cycles, so a
  -- decision in this cycle counts as a mismatch in flight.
  if close_st = CL_HALTED & pipe_fill = 0 &
     (forall q : rid_t do !pre.read[q].valid | pre.read[q].dropped end) &
     (dread = DR_NONE | dread = DR_RETIRED) then
    assert !tainting "epoch closed over an undecided mismatch";
    for i : entry_t do
      if i < hold.used & hold.entry[i].st = HELD then
        hold.entry[i].st := RELEASED;
        hold.entry[i].verified := true;
      endif;
    endfor;
    ckpt := ref;
    ckpt_dev_parity := ref_dev_parity;
    epoch_count := 0;
    close_st := CL_NONE;
    dread := DR_NONE;
    undefine dread_id;
  endif;

  -- device read bracket
  if dread = DR_HELD & pipe_fill = 0 then
    assert !tainting "writes released over an undecided mismatch";
    for i : entry_t do
      if i < hold.used & hold.entry[i].st = HELD then
        hold.entry[i].st := RELEASED;
        hold.entry[i].verified := true;
      endif;
    endfor;
    dread := DR_DRAIN;
  elsif dread = DR_DRAIN &
        (forall i : entry_t do i >= pre.used | pre.entry[i].st = DONE end) then
    dread := DR_ISSUED;
    hold.read[dread_id].data := mem[DEVICE];
  endif;

  -- slot decided one cycle after it enters
  if pipe_fill > 0 then
    if pipe[0] then
      if dread = DR_DRAIN | dread = DR_ISSUED | dread = DR_RETIRED then
        -- the device read cannot be replayed
        go_safe();
        return;
      endif;
      rollback();
      rb := true;
    else
      pop_slot();
    endif;
  endif;

  if dread_slot then
    push_slot(bad);
  endif;

  if !rb then

    -- halt takes effect one cycle after the close starts
    if close_st = CL_WINDOW then
      close_st := CL_DRAIN;
    elsif close_st = CL_DRAIN & !stall.valid then
      close_st := CL_HALTED;
    endif;

    -- drain one released write in program order
    issued := false;
    for i : entry_t do
      if !issued & i < pre.used & pre.entry[i].st = RELEASED then
        issued := true;
        if (pre.entry[i].word = DEVICE & !older_open(pre, i)) |
           (pre.entry[i].word != DEVICE & !older_same_word_open(pre, i)) then
          assert pre.entry[i].verified "unverified write reached the voted port";
          hold.entry[i].st := ISSUED;
        endif;
      endif;
    endfor;

    -- free the head
    freed := false;
    if pre.used > 0 & pre.entry[0].st = DONE & !snapped(pre, 0) then
      freed := true;
      for i : entry_t do
        if i < ENTRIES - 1 then
          hold.entry[i] := hold.entry[i + 1];
        endif;
      endfor;
      undefine hold.entry[ENTRIES - 1];
      hold.used := hold.used - 1;
      for q : rid_t do
        for i : entry_t do
          if i < ENTRIES - 1 then
            hold.read[q].snap[i] := hold.read[q].snap[i + 1];
          endif;
        endfor;
        hold.read[q].snap[ENTRIES - 1] := false;
      endfor;
    endif;

    -- stalled store retries
    if stall.valid & hold.used < ENTRIES then
      append(stall.word, stall.data, stall.id);
      stall.valid := false;
      undefine stall.word;
      undefine stall.data;
      undefine stall.id;
    endif;

    -- core operation
    switch kind
    case OP_NONE:
    case OP_STORE, OP_DSTORE:
      push_slot(bad);
      epoch_count := epoch_count + 1;
      stall.valid := true;
      stall.word := (kind = OP_STORE ? w : DEVICE);
      stall.data := d;
      stall.id := id;
      if hold.used < ENTRIES then
        append(stall.word, stall.data, stall.id);
        stall.valid := false;
        undefine stall.word;
        undefine stall.data;
        undefine stall.id;
      endif;
    case OP_LOAD:
      -- a load without a free read ID is not accepted
      if exists q : rid_t do !pre.read[q].valid end then
        found := false;
        for q : rid_t do
          if !found & !pre.read[q].valid then
            found := true;
            r := q;
          endif;
        endfor;
        push_slot(bad);
        epoch_count := epoch_count + 1;
        hold.read[r].valid := true;
        hold.read[r].word := w;
        hold.read[r].data := mem[w];
        hold.read[r].expect := ref[w];
        for i : entry_t do
          hold.read[r].snap[i] := i < hold.used & hold.entry[i].word = w;
        endfor;
      endif;
    case OP_DLOAD:
      if close_st = CL_NONE & exists q : rid_t do !pre.read[q].valid end then
        found := false;
        for q : rid_t do
          if !found & !pre.read[q].valid then
            found := true;
            r := q;
          endif;
        endfor;
        hold.read[r].valid := true;
        -- device data is never forwarded from held writes
        hold.read[r].word := DEVICE;
        hold.read[r].expect := ref[DEVICE];
        dread := DR_HELD;
        dread_id := r;
      endif;
    endswitch;

    -- close triggers
    if close_st = CL_NONE & dread = DR_NONE then
      if epoch_count >= EPOCH_LEN - 1 | held_count() >= HIGH_WATER |
         kind = OP_DSTORE | (kind = OP_NONE & held_count() > 0) then
        close_st := CL_WINDOW;
      endif;
    endif;
    if dread = DR_RETIRED & close_st = CL_NONE then
      close_st := CL_HALTED;
    endif;

  endif;
endrule;

endruleset;

-- the safe state is sticky until reset
rule "chip reset"
  safe
==>
begin
  reset_all();
endrule;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "settled word equals sequential memory"
  safe | forall w : word_t do word_pending(w) | mem[w] = ref[w] end;

invariant "device writes neither lost nor repeated"
  safe | word_pending(DEVICE) | dev_parity = ref_dev_parity;

invariant "epoch within its length"
  epoch_count <= EPOCH_LEN;

invariant "released entries are older than held ones"
  forall i : entry_t do forall j : entry_t do
    !(i < j & j < hold.used & hold.entry[i].st = HELD & hold.entry[j].st != HELD)
  end end;

liveness "the buffer always drains"
  safe | quiet();

-- ----------------------------------------------------------------------------
-- Reachability of the cases the checks are about
-- ----------------------------------------------------------------------------

cover "two writes to one word issued with different IDs"
  exists i : entry_t do exists j : entry_t do
    i < j & j < hold.used & hold.entry[i].word = hold.entry[j].word &
    hold.entry[i].id != hold.entry[j].id & hold.entry[i].st = ISSUED &
    hold.entry[j].st = RELEASED end end;

cover "read snapshot of a held write"
  exists r : rid_t do exists i : entry_t do
    hold.read[r].valid & hold.read[r].snap[i] & i < hold.used &
    hold.entry[i].st = HELD end end;

cover "device load after a store to the device word still in the buffer"
  dread = DR_HELD &
  (exists i : entry_t do i < hold.used & hold.entry[i].word = DEVICE &
   hold.entry[i].st != DONE end);

cover "device read issued"
  dread = DR_ISSUED;

cover "store stalled on a full buffer during a close"
  stall.valid & close_st = CL_DRAIN;

cover "write held behind an undecided mismatch"
  tainting & exists i : entry_t do i < hold.used & hold.entry[i].st = HELD end;

cover "safe state after device read"
  safe;
