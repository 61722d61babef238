-- ============================================================================
-- opk_mode_protocol.m  Mode, resync, rollback and Q-Channel protocol model
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  CORES       : 3;
  QUEUE_DEPTH : 2;
  FAULT_LIMIT : 2;
  GOOD_PC     : 0;

type
  core_t   : 0..CORES-1;
  pc_t     : 0..1;
  count_t  : 0..CORES;
  slot_t   : 0..QUEUE_DEPTH-1;
  fill_t   : 0..QUEUE_DEPTH;
  faults_t : 0..FAULT_LIMIT;

  mode_t    : enum {TMR, DUAL, SAFE};
  core_st_t : enum {RUNNING, HALTING, HALTED, HELD, OFF};
  cmd_t     : enum {CMD_HALT, CMD_RESET, CMD_RESTORE, CMD_RELEASE};
  fault_t   : enum {TRANSIENT, PERMANENT, LONE_COPY, MISMATCH};
  q_st_t    : enum {Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED, Q_CONTINUE};

  resync_ph_t   : enum {R_IDLE, R_DRAIN, R_HALT, R_COPY};
  entry_ph_t    : enum {E_IDLE, E_HALT, E_QUIESCE};
  rollback_ph_t : enum {B_IDLE, B_CLOSE, B_RESTORE, B_DRAIN};
  rejoin_ph_t   : enum {J_IDLE, J_QPHASE, J_WAIT, J_HALT, J_COPY};

  core_r : record
    st    : core_st_t;
    hung  : boolean;
    pc    : pc_t;
    store : boolean;
  end;

  cmd_r : record
    kind : cmd_t;
    pc   : pc_t;
  end;

  queue_r : record
    fill : fill_t;
    slot : array [slot_t] of cmd_r;
  end;

  ack_r : record
    valid : boolean;
    pc    : pc_t;
  end;

  fault_msg_r : record
    valid : boolean;
    kind  : fault_t;
    core  : core_t;
  end;

  qchan_r : record
    qreqn    : boolean;
    qacceptn : boolean;
    qdeny    : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  -- cores and their command and acknowledge channels
  core      : array [core_t] of core_r;
  cmdq      : array [core_t] of queue_r;
  ack       : array [core_t] of ack_r;

  -- voted bus
  aw_ready    : boolean;
  ar_ready    : boolean;
  outstanding : boolean;

  -- power controller
  qchan : array [core_t] of qchan_r;

  -- mode and power manager
  mode      : mode_t;
  vote      : array [core_t] of boolean;
  permanent : array [core_t] of boolean;
  dropped   : core_t;
  fault_msg : fault_msg_r;

  -- core the entry command drops, fixed when the command is issued
  entry_drop : core_t;

  -- halt bookkeeping shared by the sequencers
  halt_open : array [core_t] of boolean;
  halt_done : array [core_t] of boolean;
  halt_pc   : array [core_t] of pc_t;
  in_reset  : array [core_t] of boolean;

  -- sequencers
  resync_ph   : resync_ph_t;
  resync_core : core_t;
  entry_ph    : entry_ph_t;
  rollback_ph : rollback_ph_t;
  rejoin_ph   : rejoin_ph_t;

  -- checkpoint resume PC (verified copy in dual mode, live copy in TMR)
  checkpoint_pc : pc_t;

  -- fault bookkeeping, not part of the design
  faults : faults_t;
  bad    : array [core_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function q_state(c : core_t) : q_st_t;
begin
  if qchan[c].qreqn & qchan[c].qacceptn & !qchan[c].qdeny then return Q_RUN; endif;
  if !qchan[c].qreqn & qchan[c].qacceptn & !qchan[c].qdeny then return Q_REQUEST; endif;
  if !qchan[c].qreqn & !qchan[c].qacceptn & !qchan[c].qdeny then return Q_STOPPED; endif;
  if qchan[c].qreqn & !qchan[c].qacceptn & !qchan[c].qdeny then return Q_EXIT; endif;
  if !qchan[c].qreqn & qchan[c].qacceptn & qchan[c].qdeny then return Q_DENIED; endif;
  if qchan[c].qreqn & qchan[c].qacceptn & qchan[c].qdeny then return Q_CONTINUE; endif;
  error "illegal Q-Channel signal combination";
  return Q_RUN;
end;

function voters() : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do
    if vote[c] then n := n + 1; endif;
  endfor;
  return n;
end;

function bad_cores() : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do
    if bad[c] then n := n + 1; endif;
  endfor;
  return n;
end;

function lost_cores() : count_t;
var n : count_t;
begin
  n := bad_cores();
  if entry_ph = E_HALT then
    if !bad[entry_drop] then n := n + 1; endif;
  endif;
  return n;
end;

-- a pair compare detects one faulty core, not the same error in both
function pair_healthy() : boolean;
begin
  return forall c : core_t do !vote[c] | !bad[c] end;
end;

function queue_free(c : core_t) : boolean;
begin
  return cmdq[c].fill < QUEUE_DEPTH;
end;

function all_queues_free() : boolean;
begin
  return forall c : core_t do cmdq[c].fill < QUEUE_DEPTH end;
end;

function pair_queues_free() : boolean;
begin
  return forall c : core_t do !vote[c] | cmdq[c].fill < QUEUE_DEPTH end;
end;

-- every core the sequencer addresses has taken its commands and gone quiet
function settled(c : core_t) : boolean;
begin
  return cmdq[c].fill = 0 & !ack[c].valid;
end;

function voters_acked() : boolean;
begin
  return forall c : core_t do !vote[c] | halt_done[c] end;
end;

-- resume PC of the lowest-ranked voting core
function leader_pc() : pc_t;
begin
  for c : core_t do
    if vote[c] then return halt_pc[c]; endif;
  endfor;
  error "no voting core";
  return GOOD_PC;
end;

function voter_pcs_equal() : boolean;
begin
  return forall a : core_t do forall b : core_t do
    !vote[a] | !vote[b] | halt_pc[a] = halt_pc[b] end end;
end;

procedure push(c : core_t; kind : cmd_t);
begin
  assert cmdq[c].fill < QUEUE_DEPTH "command queue overflow";
  assert core[c].st != OFF "command sent to a powered-off core";
  cmdq[c].slot[cmdq[c].fill].kind := kind;
  cmdq[c].fill := cmdq[c].fill + 1;
end;

procedure push_restore(c : core_t; pc : pc_t);
begin
  assert cmdq[c].fill < QUEUE_DEPTH "command queue overflow";
  assert core[c].st != OFF "command sent to a powered-off core";
  cmdq[c].slot[cmdq[c].fill].kind := CMD_RESTORE;
  cmdq[c].slot[cmdq[c].fill].pc := pc;
  cmdq[c].fill := cmdq[c].fill + 1;
end;

procedure pop(c : core_t);
begin
  for i : slot_t do
    if i < QUEUE_DEPTH - 1 then
      cmdq[c].slot[i] := cmdq[c].slot[i + 1];
    endif;
  endfor;
  undefine cmdq[c].slot[QUEUE_DEPTH - 1];
  cmdq[c].fill := cmdq[c].fill - 1;
end;

procedure clear_halts();
begin
  for c : core_t do
    halt_open[c] := false;
    halt_done[c] := false;
    undefine halt_pc[c];
  endfor;
end;

procedure send_halt(c : core_t);
begin
  push(c, CMD_HALT);
  halt_open[c] := true;
  halt_done[c] := false;
  undefine halt_pc[c];
end;

procedure send_restore(c : core_t; pc : pc_t);
begin
  push_restore(c, pc);
  halt_open[c] := false;
  halt_done[c] := false;
  undefine halt_pc[c];
  in_reset[c] := true;
end;

procedure send_reset(c : core_t);
begin
  push(c, CMD_RESET);
  halt_open[c] := false;
  halt_done[c] := false;
  undefine halt_pc[c];
  in_reset[c] := true;
end;

procedure send_release(c : core_t);
begin
  push(c, CMD_RELEASE);
  in_reset[c] := false;
end;

-- Sticky until reset. A request on fewer than two lost cores is a
-- protocol error, because a single fault must always be masked. The core
-- an issued entry command drops counts as lost.
procedure go_safe();
begin
  assert lost_cores() >= 2 "safe state requested on a single fault";
  mode := SAFE;
  for c : core_t do
    vote[c] := false;
  endfor;
  resync_ph := R_IDLE;
  undefine resync_core;
  entry_ph := E_IDLE;
  undefine entry_drop;
  rollback_ph := B_IDLE;
  rejoin_ph := J_IDLE;
  clear_halts();
  aw_ready := false;
  ar_ready := false;
  fault_msg.valid := false;
  undefine fault_msg.kind;
  undefine fault_msg.core;
end;

procedure start_resync(m : core_t);
begin
  resync_ph := R_DRAIN;
  resync_core := m;
  aw_ready := false;
  ar_ready := false;
end;

procedure start_rollback();
begin
  assert rejoin_ph != J_COPY "rollback during a halt-and-copy phase";
  if rejoin_ph = J_HALT then
    rejoin_ph := J_WAIT;
  endif;
  -- halts of a preempted close stay open until the restore is sent, so
  -- their acknowledges are taken and dropped
  rollback_ph := B_RESTORE;
  aw_ready := false;
  ar_ready := false;
end;

procedure inject(c : core_t);
begin
  faults := faults + 1;
  bad[c] := true;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  for c : core_t do
    core[c].st := RUNNING;
    core[c].hung := false;
    core[c].pc := GOOD_PC;
    core[c].store := false;
    cmdq[c].fill := 0;
    undefine cmdq[c].slot;
    ack[c].valid := false;
    undefine ack[c].pc;
    qchan[c].qreqn := true;
    qchan[c].qacceptn := true;
    qchan[c].qdeny := false;
    vote[c] := true;
    permanent[c] := false;
    bad[c] := false;
    in_reset[c] := false;
  endfor;
  clear_halts();
  aw_ready := true;
  ar_ready := true;
  outstanding := false;
  mode := TMR;
  undefine dropped;
  fault_msg.valid := false;
  undefine fault_msg.kind;
  undefine fault_msg.core;
  resync_ph := R_IDLE;
  undefine resync_core;
  entry_ph := E_IDLE;
  undefine entry_drop;
  rollback_ph := B_IDLE;
  rejoin_ph := J_IDLE;
  checkpoint_pc := GOOD_PC;
  faults := 0;
end;

-- ----------------------------------------------------------------------------
-- Cores
-- ----------------------------------------------------------------------------

ruleset c : core_t do

  rule "core takes command"
    cmdq[c].fill > 0
  ==>
  var kind : cmd_t;
  begin
    kind := cmdq[c].slot[0].kind;
    switch kind
    case CMD_HALT:
      if core[c].st = RUNNING then
        core[c].st := HALTING;
      else
        error "halt in a state that does not expect it";
      endif;
    case CMD_RESET, CMD_RESTORE:
      if core[c].st = OFF then
        error "reset of a powered-off core";
      endif;
      core[c].st := HELD;
      core[c].hung := false;
      core[c].store := false;
      if kind = CMD_RESTORE then
        core[c].pc := cmdq[c].slot[0].pc;
      else
        undefine core[c].pc;
      endif;
    case CMD_RELEASE:
      if core[c].st = HALTED | core[c].st = HELD then
        assert !isundefined(core[c].pc) "core released without state";
        core[c].st := RUNNING;
      else
        error "release in a state that does not expect it";
      endif;
    endswitch;
    pop(c);
  endrule;

  -- the acknowledge waits until every write of the core is accepted
  rule "core acknowledges halt"
    core[c].st = HALTING & !core[c].hung & !core[c].store & !ack[c].valid
  ==>
  begin
    ack[c].valid := true;
    ack[c].pc := core[c].pc;
    core[c].st := HALTED;
  endrule;

  rule "core retires store"
    core[c].st = RUNNING & !core[c].hung & !core[c].store
  ==>
  begin
    core[c].store := true;
  endrule;

  rule "core store accepted"
    core[c].store & aw_ready & (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    core[c].store := false;
    outstanding := true;
  endrule;

  rule "core read accepted"
    core[c].st = RUNNING & !core[c].hung & ar_ready & !outstanding
  ==>
  begin
    outstanding := true;
  endrule;

endruleset;

rule "voted responses return"
  outstanding
==>
begin
  outstanding := false;
endrule;

-- ----------------------------------------------------------------------------
-- Power controller (Q-Channel device)
-- ----------------------------------------------------------------------------

ruleset c : core_t do

  rule "power controller accepts"
    mode != SAFE & q_state(c) = Q_REQUEST
  ==>
  begin
    assert core[c].st = HELD & cmdq[c].fill = 0 "powered off a core that is not held";
    assert !vote[c] "powered off a voting core";
    qchan[c].qacceptn := false;
    core[c].st := OFF;
    undefine core[c].pc;
    core[c].hung := false;
    core[c].store := false;
  endrule;

  rule "power controller denies"
    mode != SAFE & q_state(c) = Q_REQUEST
  ==>
  begin
    qchan[c].qdeny := true;
  endrule;

  rule "power controller powers up"
    mode != SAFE & q_state(c) = Q_EXIT
  ==>
  begin
    assert core[c].st = OFF "power-up of a powered core";
    core[c].st := HELD;
    qchan[c].qacceptn := true;
  endrule;

  rule "power controller ends deny"
    mode != SAFE & q_state(c) = Q_CONTINUE
  ==>
  begin
    qchan[c].qdeny := false;
  endrule;

  -- the controller side always completes a deny
  rule "controller answers deny"
    mode != SAFE & q_state(c) = Q_DENIED
  ==>
  begin
    qchan[c].qreqn := true;
  endrule;

endruleset;

-- ----------------------------------------------------------------------------
-- Faults
-- ----------------------------------------------------------------------------

ruleset c : core_t do

  rule "fault outvotes core in TMR"
    mode = TMR & faults < FAULT_LIMIT & !bad[c] & !fault_msg.valid &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    inject(c);
    fault_msg.valid := true;
    fault_msg.kind := TRANSIENT;
    fault_msg.core := c;
  endrule;

  rule "fault reaches permanent threshold"
    mode = TMR & faults < FAULT_LIMIT & !bad[c] & !fault_msg.valid &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    inject(c);
    fault_msg.valid := true;
    fault_msg.kind := PERMANENT;
    fault_msg.core := c;
  endrule;

  -- a missing copy at window close counts against its own core
  rule "core hangs in TMR"
    mode = TMR & faults < FAULT_LIMIT & !bad[c] & !fault_msg.valid &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    inject(c);
    core[c].hung := true;
    fault_msg.valid := true;
    fault_msg.kind := TRANSIENT;
    fault_msg.core := c;
  endrule;

  rule "core issues lone request copy"
    mode = TMR & faults < FAULT_LIMIT & !bad[c] & !fault_msg.valid &
    core[c].st = RUNNING
  ==>
  begin
    inject(c);
    fault_msg.valid := true;
    fault_msg.kind := LONE_COPY;
    fault_msg.core := c;
  endrule;

  -- common cause, two faults at once: the two other cores hang and the
  -- request copy of core c is left alone past the hang time
  rule "two cores hang"
    mode = TMR & faults = 0 & !fault_msg.valid & resync_ph = R_IDLE &
    entry_ph = E_IDLE & core[c].st = RUNNING &
    (forall o : core_t do o = c | (vote[o] & core[o].st = RUNNING) end)
  ==>
  begin
    for o : core_t do
      if o != c then
        inject(o);
        core[o].hung := true;
      endif;
    endfor;
    fault_msg.valid := true;
    fault_msg.kind := LONE_COPY;
    fault_msg.core := c;
  endrule;

  -- Dual mode. The fault stays latent until a retire mismatch shows it,
  -- and a corrupted resume PC shows only in the halt acknowledge.
  rule "fault corrupts pair core"
    mode = DUAL & faults < FAULT_LIMIT & vote[c] & pair_healthy() &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    inject(c);
  endrule;

  rule "fault corrupts pair core resume PC"
    mode = DUAL & faults < FAULT_LIMIT & vote[c] & pair_healthy() &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    inject(c);
    core[c].pc := 1 - GOOD_PC;
  endrule;

  rule "pair core hangs"
    mode = DUAL & faults < FAULT_LIMIT & vote[c] & pair_healthy() &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    inject(c);
    core[c].hung := true;
  endrule;

  -- retire or bus mismatch, or hang time with one copy
  rule "pair mismatch detected"
    mode = DUAL & vote[c] & bad[c] & !fault_msg.valid &
    (core[c].st = RUNNING | core[c].st = HALTING)
  ==>
  begin
    fault_msg.valid := true;
    fault_msg.kind := MISMATCH;
    undefine fault_msg.core;
  endrule;

endruleset;

-- ----------------------------------------------------------------------------
-- Mode and power manager: classifier decisions
-- ----------------------------------------------------------------------------

rule "manager takes fault decision"
  fault_msg.valid
==>
var kind : fault_t;
var c    : core_t;
begin
  kind := fault_msg.kind;
  if kind != MISMATCH then
    c := fault_msg.core;
  endif;
  fault_msg.valid := false;
  undefine fault_msg.kind;
  undefine fault_msg.core;

  switch mode
  case TMR:
    if kind = MISMATCH then
      error "pair mismatch in TMR mode";
    endif;
    if resync_ph != R_IDLE then
      -- further faults on the resynchronized core are ignored
      if c != resync_core & vote[c] then
        go_safe();
      endif;
    elsif entry_ph = E_HALT then
      -- The dropped core is fixed by the entry command. A fault on it
      -- only takes it out of the vote early, and a fault on a pair core
      -- leaves one good core.
      if c = entry_drop then
        vote[c] := false;
        if kind = PERMANENT then
          permanent[c] := true;
        endif;
      elsif vote[c] then
        go_safe();
      endif;
    elsif entry_ph = E_QUIESCE then
      error "TMR fault after dual entry released the pair";
    else
      -- A lone request copy past the hang time is discarded and charged
      -- to its own core. Two hung cores then trip the resync watchdog.
      switch kind
      case TRANSIENT, LONE_COPY:
        vote[c] := false;
        start_resync(c);
      case PERMANENT:
        vote[c] := false;
        permanent[c] := true;
        entry_ph := E_HALT;
        entry_drop := c;
      endswitch;
    endif;
  case DUAL:
    if kind != MISMATCH then
      error "TMR decision in dual mode";
    endif;
    -- the epoch under rollback is discarded whole
    -- A rejoin halt whose close has not passed is preempted and retried.
    -- Once the close passes no mismatch can follow until the release.
    if rollback_ph != B_RESTORE & rollback_ph != B_DRAIN then
      start_rollback();
    endif;
  case SAFE:
  endswitch;
endrule;

-- halt acknowledges
ruleset c : core_t do
  rule "manager takes halt acknowledge"
    ack[c].valid
  ==>
  begin
    if halt_open[c] then
      halt_open[c] := false;
      halt_done[c] := true;
      halt_pc[c] := ack[c].pc;
    elsif in_reset[c] | mode = SAFE then
      -- a reset sent after the halt cancels it, and the late acknowledge
      -- of a core that was not waited for is dropped
    else
      error "halt acknowledge that no sequence expects";
    endif;
    ack[c].valid := false;
    undefine ack[c].pc;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Resynchronization engine
-- ----------------------------------------------------------------------------

rule "resync halts all cores"
  resync_ph = R_DRAIN & !outstanding & all_queues_free()
==>
begin
  -- Retired stores still waiting for AW must be accepted before a core
  -- can acknowledge, so AW ready returns once the halt is on its way.
  -- Reads stay blocked and are abandoned at the halt.
  for c : core_t do
    send_halt(c);
  endfor;
  aw_ready := true;
  resync_ph := R_HALT;
endrule;

rule "resync restores all cores"
  resync_ph = R_HALT & voters_acked() & !outstanding & all_queues_free()
==>
var pc : pc_t;
begin
  if !voter_pcs_equal() then
    go_safe();
  else
    pc := leader_pc();
    checkpoint_pc := pc;
    for c : core_t do
      send_restore(c, pc);
    endfor;
    aw_ready := false;
    resync_ph := R_COPY;
  endif;
endrule;

rule "resync releases all cores"
  resync_ph = R_COPY & all_queues_free() &
  (forall c : core_t do settled(c) & core[c].st = HELD end)
==>
begin
  for c : core_t do
    send_release(c);
    bad[c] := false;
  endfor;
  vote[resync_core] := true;
  clear_halts();
  undefine resync_core;
  resync_ph := R_IDLE;
  aw_ready := true;
  ar_ready := true;
endrule;

-- The timer itself is not modelled. It can expire only while a voting core
-- that will never acknowledge is awaited, so every other wait has to end.
rule "resync watchdog expires"
  resync_ph = R_HALT &
  (exists c : core_t do vote[c] & halt_open[c] & core[c].hung end)
==>
begin
  go_safe();
endrule;

-- ----------------------------------------------------------------------------
-- Dual-mode entry
-- ----------------------------------------------------------------------------

rule "register write requests dual mode"
  mode = TMR & resync_ph = R_IDLE & entry_ph = E_IDLE & !fault_msg.valid &
  voters() = CORES
==>
begin
  entry_ph := E_HALT;
  entry_drop := CORES - 1;
endrule;

rule "entry halts all cores"
  entry_ph = E_HALT & (forall c : core_t do !halt_open[c] & !halt_done[c] end) &
  all_queues_free() &
  (forall c : core_t do core[c].st = RUNNING | core[c].st = HALTING end) &
  (forall c : core_t do cmdq[c].fill = 0 end)
==>
begin
  for c : core_t do
    send_halt(c);
  endfor;
endrule;

-- like an epoch close, the checkpoint waits for decisions in flight
rule "entry takes checkpoint and drops core"
  entry_ph = E_HALT & (exists c : core_t do halt_open[c] | halt_done[c] end) &
  voters_acked() & !fault_msg.valid & pair_queues_free()
==>
var drop : core_t;
begin
  if voters() < CORES - 1 then
    go_safe();
  elsif !voter_pcs_equal() then
    go_safe();
  else
    drop := entry_drop;
    checkpoint_pc := leader_pc();
    vote[drop] := false;
    dropped := drop;
    mode := DUAL;
    -- the halt of the dropped core stays open until its reset is sent
    for c : core_t do
      if c != drop then
        send_release(c);
        halt_done[c] := false;
        undefine halt_pc[c];
      endif;
    endfor;
    entry_ph := E_QUIESCE;
    undefine entry_drop;
  endif;
endrule;

rule "entry holds dropped core in reset"
  entry_ph = E_QUIESCE & !in_reset[dropped] & queue_free(dropped)
==>
begin
  send_reset(dropped);
endrule;

rule "entry requests quiescence"
  entry_ph = E_QUIESCE & in_reset[dropped] & settled(dropped) &
  core[dropped].st = HELD
==>
begin
  qchan[dropped].qreqn := false;
  entry_ph := E_IDLE;
endrule;

-- ----------------------------------------------------------------------------
-- Epoch close and rollback
-- ----------------------------------------------------------------------------

rule "epoch close halts pair"
  mode = DUAL & rollback_ph = B_IDLE & entry_ph = E_IDLE &
  rejoin_ph != J_HALT & rejoin_ph != J_COPY & pair_queues_free() &
  (forall c : core_t do !vote[c] | core[c].st = RUNNING end)
==>
begin
  for c : core_t do
    if vote[c] then send_halt(c); endif;
  endfor;
  rollback_ph := B_CLOSE;
endrule;

-- no mismatch may be in flight when the flags flip
rule "epoch close flips checkpoint"
  rollback_ph = B_CLOSE & voters_acked() & !fault_msg.valid & pair_queues_free()
==>
begin
  if voter_pcs_equal() then
    checkpoint_pc := leader_pc();
    for c : core_t do
      if vote[c] then send_release(c); endif;
    endfor;
    clear_halts();
    rollback_ph := B_IDLE;
  else
    -- differing resume PCs block the close
    start_rollback();
  endif;
endrule;

rule "rollback restores pair"
  rollback_ph = B_RESTORE & pair_queues_free()
==>
begin
  for c : core_t do
    if vote[c] then send_restore(c, checkpoint_pc); endif;
  endfor;
  rollback_ph := B_DRAIN;
endrule;

-- responses of the discarded epoch drain before release
rule "rollback releases pair"
  rollback_ph = B_DRAIN & !outstanding & pair_queues_free() &
  (forall c : core_t do !vote[c] | (settled(c) & core[c].st = HELD) end)
==>
begin
  for c : core_t do
    if vote[c] then
      send_release(c);
      bad[c] := false;
    endif;
  endfor;
  rollback_ph := B_IDLE;
  aw_ready := true;
  ar_ready := true;
endrule;

-- ----------------------------------------------------------------------------
-- Rejoin
-- ----------------------------------------------------------------------------

-- register write of TMR mode or QACTIVE from the power controller
rule "rejoin requested"
  mode = DUAL & rejoin_ph = J_IDLE & entry_ph = E_IDLE & !permanent[dropped]
==>
begin
  rejoin_ph := J_QPHASE;
endrule;

rule "rejoin requests power-up"
  rejoin_ph = J_QPHASE & q_state(dropped) = Q_STOPPED
==>
begin
  qchan[dropped].qreqn := true;
endrule;

-- A deny means the core was never powered off, but the phase still ends
-- only after QDENY falls and the channel is back in its run state.
rule "rejoin Q-Channel phase ends"
  rejoin_ph = J_QPHASE & core[dropped].st = HELD & q_state(dropped) = Q_RUN
==>
begin
  rejoin_ph := J_WAIT;
endrule;

rule "rejoin halts pair"
  rejoin_ph = J_WAIT & rollback_ph = B_IDLE & pair_queues_free() &
  (forall c : core_t do !vote[c] | core[c].st = RUNNING end)
==>
begin
  for c : core_t do
    if vote[c] then send_halt(c); endif;
  endfor;
  rejoin_ph := J_HALT;
endrule;

-- close the epoch at the halt, drain held writes, then copy to all three
rule "rejoin closes epoch and restores all cores"
  rejoin_ph = J_HALT & voters_acked() & !fault_msg.valid & !outstanding &
  all_queues_free()
==>
var pc : pc_t;
begin
  if voter_pcs_equal() then
    pc := leader_pc();
    checkpoint_pc := pc;
    for c : core_t do
      send_restore(c, pc);
    endfor;
    aw_ready := false;
    ar_ready := false;
    rejoin_ph := J_COPY;
  else
    start_rollback();
  endif;
endrule;

rule "rejoin releases all cores"
  rejoin_ph = J_COPY & all_queues_free() &
  (forall c : core_t do settled(c) & core[c].st = HELD end)
==>
begin
  for c : core_t do
    send_release(c);
    vote[c] := true;
    bad[c] := false;
  endfor;
  clear_halts();
  mode := TMR;
  undefine dropped;
  rejoin_ph := J_IDLE;
  aw_ready := true;
  ar_ready := true;
endrule;

-- ----------------------------------------------------------------------------
-- Safe state
-- ----------------------------------------------------------------------------

rule "safe state holds"
  mode = SAFE
==>
begin
endrule;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "voting core has its Q-Channel in run"
  forall c : core_t do
    !vote[c] | (q_state(c) = Q_RUN & core[c].st != OFF)
  end;

invariant "one halt sequence at a time"
  (resync_ph = R_HALT | resync_ph = R_COPY ? 1 : 0) +
  (entry_ph = E_HALT ? 1 : 0) +
  (rollback_ph != B_IDLE ? 1 : 0) +
  (rejoin_ph = J_HALT | rejoin_ph = J_COPY ? 1 : 0) <= 1;

invariant "rollback never waits behind a rejoin"
  rollback_ph = B_IDLE | (rejoin_ph != J_HALT & rejoin_ph != J_COPY);

invariant "a majority or a pair always votes"
  mode = SAFE | voters() >= 2;

invariant "checkpoint resume PC comes from a correct core"
  checkpoint_pc = GOOD_PC;

invariant "dual mode has a dropped core"
  (mode = DUAL) = !isundefined(dropped) | mode = SAFE;

liveness "every sequence ends or the safe state is requested"
  mode = SAFE | (resync_ph = R_IDLE & entry_ph = E_IDLE & rollback_ph = B_IDLE);

liveness "every rejoin ends or the safe state is requested"
  mode = SAFE | rejoin_ph = J_IDLE;

-- ----------------------------------------------------------------------------
-- Reachability of the cases the checks are about
-- ----------------------------------------------------------------------------

cover "resync running with a retired store pending"
  resync_ph = R_HALT & exists c : core_t do core[c].store end;

cover "second fault during resync"
  resync_ph != R_IDLE & bad_cores() = 2;

cover "resync watchdog armed by two hung cores"
  resync_ph = R_HALT &
  (exists c : core_t do vote[c] & halt_open[c] & core[c].hung end);

cover "dual entry on a permanent fault"
  entry_ph = E_QUIESCE & permanent[dropped];

cover "fault during dual entry"
  entry_ph = E_HALT & voters() = CORES - 1 & !permanent[0] & !permanent[1] &
  !permanent[2];

cover "safe state on a pair core fault after the entry command"
  mode = SAFE & bad_cores() = 1;

cover "rollback preempts an epoch close"
  rollback_ph = B_RESTORE &
  (exists c : core_t do vote[c] & (halt_open[c] | halt_done[c]) end);

cover "rollback during rejoin Q-Channel phase"
  rollback_ph != B_IDLE & rejoin_ph = J_QPHASE;

cover "rollback preempted a rejoin halt"
  rollback_ph = B_RESTORE & rejoin_ph = J_WAIT &
  (exists c : core_t do vote[c] & (halt_open[c] | halt_done[c]) end);

cover "deny during rejoin"
  rejoin_ph = J_QPHASE & q_state(dropped) = Q_DENIED;

cover "power-up during rejoin"
  rejoin_ph = J_QPHASE & q_state(dropped) = Q_EXIT;

cover "resume PCs differ at a close"
  (rollback_ph = B_CLOSE | rejoin_ph = J_HALT) & voters_acked() &
  !voter_pcs_equal();

cover "rejoin copy under way"
  rejoin_ph = J_COPY;

cover "safe state"
  mode = SAFE;
