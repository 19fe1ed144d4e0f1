-- Invalidation against in-flight work in one instance, one rule per clock cycle

const
  WALKS: 2;
  PENDING: 2;
  AGE_LIMIT: 3;

  -- false gives the rule as first written
  ADDRESS_WINDOW: true;

type
  walk_t: 0 .. WALKS - 1;
  walk_pick_t: 0 .. WALKS;
  slot_t: 0 .. PENDING - 1;
  count_t: 0 .. PENDING;
  age_t: 0 .. AGE_LIMIT;
  step_t: 0 .. 4;

  -- ADDRESS: the stage-1 leaf of page V changes, address invalidation of V.
  -- GUEST: the stage-2 leaf of guest page G, which holds V's stage-1 tables,
  -- changes, guest-address invalidation of G. Under GUEST the L2 entry of V
  -- stands for an SRAM entry and a superpage entry alike, because the flash
  -- clear and the superpage clear both land at the end of the cycle after the
  -- apply.
  scope_t: enum { ADDRESS, GUEST };

  op_kind_t: enum { LOOKUP, INV_READ, INSTALL };
  walk_phase_t: enum {
    NONLEAF,
    S2_FIRST,
    S2_FIRST_READ,
    L1_READ,
    S2_SECOND,
    S2_SECOND_READ,
    NONLEAF_FILL,
    LEAF_READ,
    RESULT
  };
  slot_phase_t: enum { ARBITRATE, IN_L2, WALK_WAIT, ON_WALK, ON_INSTALL, FOLLOWER };
  sync_phase_t: enum { IDLE, WAIT_APPLY, DRAIN, DONE };

  -- old: derived from the mapping that software changes
  entry_rec_t: record
    valid: boolean;
    old: boolean;
  end;

  walk_rec_t: record
    active: boolean;
    phase: walk_phase_t;
    epoch: boolean;
    stale: boolean;
    old: boolean;
  end;

  slot_rec_t: record
    valid: boolean;
    phase: slot_phase_t;
    epoch: boolean;
    stale: boolean;
    leader: slot_t;
    walk: walk_t;
  end;

  op_rec_t: record
    valid: boolean;
    kind: op_kind_t;
    stale: boolean;
    hit: boolean;
    old: boolean;
    epoch: boolean;
    slot: slot_t;
    target: array [slot_t] of boolean;
  end;

  install_rec_t: record
    valid: boolean;
    stale: boolean;
    old: boolean;
    epoch: boolean;
    target: array [slot_t] of boolean;
  end;

  fill_rec_t: record
    valid: boolean;
    stale: boolean;
    old: boolean;
    epoch: boolean;
  end;

  state_t: record
    scope: scope_t;
    superpage: boolean;
    step: step_t;
    changed: boolean;
    applied: boolean;
    inv_read_wait: boolean;
    window_open: boolean;
    l2_clear: boolean;
    inv_age: age_t;
    install_age: age_t;
    warm_sync: sync_phase_t;
    sync: sync_phase_t;
    epoch: boolean;

    utlb: entry_rec_t;
    l2: entry_rec_t;
    pwc_nonleaf: entry_rec_t;
    pwc_stage2: entry_rec_t;

    slot: array [slot_t] of slot_rec_t;
    downstream: array [boolean] of array [boolean] of count_t;
    walk: array [walk_t] of walk_rec_t;
    install: install_rec_t;
    match: op_rec_t;
    l2_fill: op_rec_t;
    fill_nonleaf: fill_rec_t;
    fill_stage2: fill_rec_t;

    bad_install: boolean;
  end;

var
  s: state_t;

function accepted(var p: state_t): count_t;
var total: 0 .. 2 * PENDING;
begin
  total := 0;
  for i: slot_t do
    if p.slot[i].valid then
      total := total + 1;
    end;
  end;
  for e: boolean do
    for o: boolean do
      total := total + p.downstream[e][o];
    end;
  end;
  return total;
end;

function epoch_count(var p: state_t; e: boolean): 0 .. 16;
var total: 0 .. 16;
begin
  total := p.downstream[e][false] + p.downstream[e][true];
  for i: slot_t do
    if p.slot[i].valid & p.slot[i].epoch = e then
      total := total + 1;
    end;
  end;
  for w: walk_t do
    if p.walk[w].active & p.walk[w].epoch = e then
      total := total + 1;
    end;
  end;
  if p.install.valid & p.install.epoch = e then
    total := total + 1;
  end;
  if p.match.valid & p.match.kind = INSTALL & p.match.epoch = e then
    total := total + 1;
  end;
  if p.l2_fill.valid & p.l2_fill.kind = INSTALL & p.l2_fill.epoch = e then
    total := total + 1;
  end;
  if p.fill_nonleaf.valid & p.fill_nonleaf.epoch = e then
    total := total + 1;
  end;
  if p.fill_stage2.valid & p.fill_stage2.epoch = e then
    total := total + 1;
  end;
  return total;
end;

function op_old(o: op_rec_t): boolean;
begin
  return o.valid
       & ((o.kind = INSTALL & o.old) | (o.kind = LOOKUP & !isundefined(o.hit) & o.hit & o.old));
end;

-- Anything that holds or carries the old mapping
function old_anywhere(var p: state_t): boolean;
begin
  return (p.utlb.valid & p.utlb.old)
       | (p.l2.valid & p.l2.old)
       | (p.pwc_nonleaf.valid & p.pwc_nonleaf.old)
       | (p.pwc_stage2.valid & p.pwc_stage2.old)
       | p.downstream[false][true] > 0
       | p.downstream[true][true] > 0
       | (exists w: walk_t do p.walk[w].active & p.walk[w].old end)
       | (p.install.valid & p.install.old)
       | op_old(p.match)
       | op_old(p.l2_fill)
       | (p.fill_nonleaf.valid & p.fill_nonleaf.old)
       | (p.fill_stage2.valid & p.fill_stage2.old);
end;

function walk_in_pipe(var p: state_t; w: walk_t): boolean;
begin
  return p.walk[w].active
       & (p.walk[w].phase = NONLEAF
          | p.walk[w].phase = S2_FIRST
          | p.walk[w].phase = S2_SECOND
          | p.walk[w].phase = NONLEAF_FILL);
end;

function walk_on_memory(var p: state_t; w: walk_t): boolean;
begin
  return p.walk[w].active
       & (p.walk[w].phase = S2_FIRST_READ
          | p.walk[w].phase = L1_READ
          | p.walk[w].phase = S2_SECOND_READ
          | p.walk[w].phase = LEAF_READ);
end;

-- Writes into a table, with the ghost check that nothing old is installed
-- once the invalidation has applied
procedure write_entry(var e: entry_rec_t; old: boolean; applied: boolean);
begin
  if old & applied then
    s.bad_install := true;
  end;
  e.valid := true;
  e.old := old;
end;

procedure clear_op(var o: op_rec_t);
begin
  undefine o;
  o.valid := false;
end;

procedure tidy();
begin
  for i: slot_t do
    if !s.slot[i].valid then
      undefine s.slot[i];
      s.slot[i].valid := false;
    else
      if s.slot[i].phase != FOLLOWER then
        undefine s.slot[i].leader;
      end;
      if s.slot[i].phase != ON_WALK then
        undefine s.slot[i].walk;
      end;
    end;
  end;
  for w: walk_t do
    if !s.walk[w].active then
      undefine s.walk[w];
      s.walk[w].active := false;
    end;
  end;
  if !s.install.valid then
    undefine s.install;
    s.install.valid := false;
  end;
  if !s.fill_nonleaf.valid then
    undefine s.fill_nonleaf;
    s.fill_nonleaf.valid := false;
  end;
  if !s.fill_stage2.valid then
    undefine s.fill_stage2;
    s.fill_stage2.valid := false;
  end;
  if !s.utlb.valid then
    undefine s.utlb.old;
  end;
  if !s.l2.valid then
    undefine s.l2.old;
  end;
  if !s.pwc_nonleaf.valid then
    undefine s.pwc_nonleaf.old;
  end;
  if !s.pwc_stage2.valid then
    undefine s.pwc_stage2.old;
  end;
  if !s.inv_read_wait then
    s.inv_age := 0;
  end;
  if !s.install.valid then
    s.install_age := 0;
  end;
end;

procedure new_op(var o: op_rec_t; kind: op_kind_t; stale: boolean);
begin
  undefine o;
  o.valid := true;
  o.kind := kind;
  o.stale := stale;
end;

-- Answers pending slot i and every request that joined it
procedure deliver(var p: state_t; i: slot_t; old: boolean);
begin
  for j: slot_t do
    if p.slot[j].valid & (j = i | (p.slot[j].phase = FOLLOWER & p.slot[j].leader = i)) then
      s.downstream[p.slot[j].epoch][old] := s.downstream[p.slot[j].epoch][old] + 1;
      s.slot[j].valid := false;
    end;
  end;
end;

function answered_now(var p: state_t; i: slot_t): boolean;
begin
  return p.l2_fill.valid
       & ((p.l2_fill.kind = LOOKUP & p.l2_fill.hit & p.l2_fill.slot = i)
          | (p.l2_fill.kind = INSTALL & p.l2_fill.target[i]));
end;

-- With warm set, an earlier sync runs first, so that the sync under test
-- reuses the epoch value that the earlier one drained. With superpage set, V
-- is cached in the superpage array, which the address invalidation clears by
-- its own comparators and not by the set read.
ruleset scope: scope_t; superpage: boolean; utlb_valid: boolean; l2_valid: boolean;
        nonleaf_valid: boolean; stage2_valid: boolean; warm: boolean do
  startstate "page V cached, then its mapping changes"
  begin
    undefine s;
    s.scope := scope;
    s.superpage := superpage & scope = ADDRESS;
    s.step := (warm ? 0 : 1);
    s.warm_sync := IDLE;
    s.changed := false;
    s.applied := false;
    s.inv_read_wait := false;
    s.window_open := false;
    s.l2_clear := false;
    s.inv_age := 0;
    s.install_age := 0;
    s.sync := IDLE;
    s.epoch := false;
    s.utlb.valid := utlb_valid;
    s.utlb.old := true;
    s.l2.valid := l2_valid;
    s.l2.old := true;
    s.pwc_nonleaf.valid := nonleaf_valid;
    s.pwc_nonleaf.old := scope = GUEST;
    s.pwc_stage2.valid := stage2_valid;
    s.pwc_stage2.old := scope = GUEST;
    for i: slot_t do
      s.slot[i].valid := false;
    end;
    for e: boolean do
      for o: boolean do
        s.downstream[e][o] := 0;
      end;
    end;
    for w: walk_t do
      s.walk[w].active := false;
    end;
    s.install.valid := false;
    clear_op(s.match);
    clear_op(s.l2_fill);
    s.fill_nonleaf.valid := false;
    s.fill_stage2.valid := false;
    s.bad_install := false;
    tidy();
  end;
end;

-- One clock cycle. The parameters are the inputs of the cycle: a client
-- request, a miss of another port (another page, same bank), which walk gets
-- a read response, which downstream transaction completes, which walk uses
-- the walker pipeline, whether software takes its next step, and the free
-- choice between an invalidation read and an install when neither has
-- priority.
ruleset request: boolean;
        other: boolean;
        response: walk_pick_t;
        finish: 0 .. 4;
        pick: walk_t;
        software: boolean;
        favour_install: boolean do
  rule "clock"
    (!request | accepted(s) < PENDING)
    & (response = WALKS | walk_on_memory(s, response))
    & (finish = 0 | s.downstream[finish >= 3][finish = 2 | finish = 4] > 0)
    & (walk_in_pipe(s, pick)
       | (pick = 0 & !exists w: walk_t do walk_in_pipe(s, w) end))
    & (!software | s.step < 4)
    & (!favour_install | (s.inv_read_wait & s.install.valid))
  ==>
  var p: state_t;
      apply: boolean;
      winner: 0 .. 3;
      demand: slot_t;
      found: boolean;
      free: slot_t;
      old: boolean;
      data_old: boolean;
      install_free: boolean;
  begin
    p := s;
    apply := software & p.step = 2;

    -- Software: an earlier sync, the change of the entry, its invalidation,
    -- then the sync under test
    if software then
      switch p.step
      case 0:
        s.warm_sync := WAIT_APPLY;
      case 1:
        s.changed := true;
      case 3:
        s.sync := WAIT_APPLY;
      end;
      s.step := p.step + 1;
    end;

    -- Downstream transaction ends
    if finish > 0 then
      s.downstream[finish >= 3][finish = 2 | finish = 4]
        := p.downstream[finish >= 3][finish = 2 | finish = 4] - 1;
    end;

    -- Fill register to the port and its micro-TLB
    clear_op(s.l2_fill);
    if p.l2_fill.valid then
      switch p.l2_fill.kind
      case LOOKUP:
        if p.l2_fill.hit then
          deliver(p, p.l2_fill.slot, p.l2_fill.old);
          if !p.l2_fill.stale & !p.slot[p.l2_fill.slot].stale then
            write_entry(s.utlb, p.l2_fill.old, p.applied);
          end;
        else
          s.slot[p.l2_fill.slot].phase := WALK_WAIT;
        end;
      case INSTALL:
        for i: slot_t do
          if p.l2_fill.target[i] then
            deliver(p, i, p.l2_fill.old);
          end;
        end;
        if !p.l2_fill.stale then
          write_entry(s.utlb, p.l2_fill.old, p.applied);
        end;
      case INV_READ:
      end;
    end;

    -- Match stage: search, read, install, set clear
    clear_op(s.match);
    if p.match.valid then
      s.l2_fill := p.match;
      switch p.match.kind
      case LOOKUP:
        s.l2_fill.hit := p.l2.valid;
        if p.l2.valid then
          s.l2_fill.old := p.l2.old;
          if p.window_open & p.l2.old & !p.superpage then
            cover "lookup reads the old entry before the set clear" true;
          end;
          if p.l2_clear & p.l2.old then
            cover "lookup of the apply cycle reads the entry before its clear" true;
          end;
        end;
      case INSTALL:
        -- The clear is applied after the write, which is right only because
        -- an install in the clear cycle is stale
        if !p.match.stale then
          assert !p.l2_clear "install writes in the cycle of a clear";
          write_entry(s.l2, p.match.old, p.applied);
        end;
      case INV_READ:
        if !p.superpage then
          s.l2.valid := false;
        end;
        s.window_open := false;
      end;
    end;

    -- The flash clear of the valid bits and the superpage clear land at the
    -- end of the cycle after the apply, so the match stage of that cycle
    -- still reads the entry. The lookup there entered in the apply cycle and
    -- is stale.
    s.l2_clear := false;
    if p.l2_clear then
      if p.l2.valid then
        cover "superpage entry clears ahead of the set read" p.superpage & p.window_open;
      end;
      s.l2.valid := false;
    end;

    -- Arbitration: demand lookups first, unless an invalidation read or an
    -- install has waited AGE_LIMIT cycles
    found := false;
    for i: slot_t do
      if !found & p.slot[i].valid & p.slot[i].phase = ARBITRATE then
        found := true;
        demand := i;
      end;
    end;
    if p.inv_read_wait & p.inv_age >= AGE_LIMIT then
      winner := 2;
    elsif p.install.valid & p.install_age >= AGE_LIMIT then
      winner := 3;
    elsif other then
      winner := 0;
    elsif found then
      winner := 1;
    elsif p.inv_read_wait & p.install.valid then
      winner := (favour_install ? 3 : 2);
    elsif p.inv_read_wait then
      winner := 2;
    elsif p.install.valid then
      winner := 3;
    else
      winner := 0;
    end;

    switch winner
    case 1:
      new_op(s.match, LOOKUP, p.slot[demand].stale | (ADDRESS_WINDOW & p.window_open));
      s.match.slot := demand;
      s.slot[demand].phase := IN_L2;
      if p.inv_read_wait then
        cover "demand lookup goes ahead of the invalidation read" true;
      end;
    case 2:
      new_op(s.match, INV_READ, false);
      s.inv_read_wait := false;
    case 3:
      new_op(s.match, INSTALL, p.install.stale);
      s.match.old := p.install.old;
      s.match.epoch := p.install.epoch;
      s.match.target := p.install.target;
      s.install.valid := false;
    end;
    if other & winner = 0 & p.inv_read_wait then
      cover "other ports hold off the invalidation read" p.inv_age = AGE_LIMIT - 1;
    end;
    if p.inv_read_wait & winner != 2 & p.inv_age < AGE_LIMIT then
      s.inv_age := p.inv_age + 1;
    end;
    if p.install.valid & winner != 3 & p.install_age < AGE_LIMIT then
      s.install_age := p.install_age + 1;
    end;
    install_free := !p.install.valid | winner = 3;

    -- PWC installs
    s.fill_nonleaf.valid := false;
    if p.fill_nonleaf.valid & !p.fill_nonleaf.stale then
      write_entry(s.pwc_nonleaf, p.fill_nonleaf.old, p.applied);
    end;
    s.fill_stage2.valid := false;
    if p.fill_stage2.valid & !p.fill_stage2.stale then
      write_entry(s.pwc_stage2, p.fill_stage2.old, p.applied);
    end;

    -- Walker pipeline: PWC lookups, one walk per cycle
    if walk_in_pipe(p, pick) then
      switch p.walk[pick].phase
      case NONLEAF:
        if p.pwc_nonleaf.valid then
          s.walk[pick].old := p.walk[pick].old | p.pwc_nonleaf.old;
          s.walk[pick].phase := LEAF_READ;
        else
          s.walk[pick].phase := S2_FIRST;
        end;
      case S2_FIRST:
        if p.pwc_stage2.valid then
          s.walk[pick].old := p.walk[pick].old | p.pwc_stage2.old;
          s.walk[pick].phase := L1_READ;
        else
          s.walk[pick].phase := S2_FIRST_READ;
        end;
      case S2_SECOND:
        if p.pwc_stage2.valid then
          s.walk[pick].old := p.walk[pick].old | p.pwc_stage2.old;
          s.walk[pick].phase := NONLEAF_FILL;
        else
          s.walk[pick].phase := S2_SECOND_READ;
        end;
      case NONLEAF_FILL:
        s.fill_nonleaf.valid := true;
        s.fill_nonleaf.stale := p.walk[pick].stale;
        s.fill_nonleaf.old := p.walk[pick].old;
        s.fill_nonleaf.epoch := p.walk[pick].epoch;
        s.walk[pick].phase := LEAF_READ;
      end;
    end;

    -- Table port: one read response per cycle
    if response < WALKS then
      data_old := p.scope = GUEST & !p.changed;
      switch p.walk[response].phase
      case S2_FIRST_READ, S2_SECOND_READ:
        s.walk[response].old := p.walk[response].old | data_old;
        s.fill_stage2.valid := true;
        s.fill_stage2.stale := p.walk[response].stale;
        s.fill_stage2.old := data_old;
        s.fill_stage2.epoch := p.walk[response].epoch;
        if p.walk[response].phase = S2_FIRST_READ then
          s.walk[response].phase := L1_READ;
        else
          s.walk[response].phase := NONLEAF_FILL;
        end;
      case L1_READ:
        s.walk[response].phase := S2_SECOND;
      case LEAF_READ:
        s.walk[response].old := p.walk[response].old | (p.scope = ADDRESS & !p.changed);
        s.walk[response].phase := RESULT;
      end;
    end;

    -- Walk result into the install queue
    found := false;
    for w: walk_t do
      if !found & install_free & p.walk[w].active & p.walk[w].phase = RESULT then
        found := true;
        s.install.valid := true;
        s.install.stale := p.walk[w].stale;
        s.install.old := p.walk[w].old;
        s.install.epoch := p.walk[w].epoch;
        for i: slot_t do
          s.install.target[i] := p.slot[i].valid & p.slot[i].phase = ON_WALK & p.slot[i].walk = w;
          if s.install.target[i] then
            s.slot[i].phase := ON_INSTALL;
          end;
        end;
        s.walk[w].active := false;
        if p.walk[w].stale & p.walk[w].old then
          cover "stale walk result goes to its requests only" true;
        end;
      end;
    end;

    -- An L2 miss attaches to a walk that is not stale, or starts one
    found := false;
    for i: slot_t do
      if !found & p.slot[i].valid & p.slot[i].phase = WALK_WAIT then
        found := true;
        for w: walk_t do
          if s.slot[i].phase = WALK_WAIT
           & p.walk[w].active & !p.walk[w].stale & p.walk[w].phase != RESULT then
            s.slot[i].phase := ON_WALK;
            s.slot[i].walk := w;
          end;
        end;
        for w: walk_t do
          if s.slot[i].phase = WALK_WAIT & !p.walk[w].active then
            s.slot[i].phase := ON_WALK;
            s.slot[i].walk := w;
            s.walk[w].active := true;
            s.walk[w].phase := NONLEAF;
            s.walk[w].epoch := p.epoch;
            s.walk[w].stale := false;
            s.walk[w].old := false;
          end;
        end;
      end;
    end;

    -- Client request to page V: micro-TLB hit, the answer of this cycle, a
    -- pending page that is not stale, or a new L2 request
    if request then
      if p.utlb.valid then
        s.downstream[p.epoch][p.utlb.old] := s.downstream[p.epoch][p.utlb.old] + 1;
      elsif p.l2_fill.valid
          & ((p.l2_fill.kind = LOOKUP & p.l2_fill.hit & !p.slot[p.l2_fill.slot].stale)
             | p.l2_fill.kind = INSTALL)
          & !p.l2_fill.stale then
        s.downstream[p.epoch][p.l2_fill.old] := s.downstream[p.epoch][p.l2_fill.old] + 1;
        cover "request takes the answer of its arrival cycle" true;
      else
        found := false;
        for i: slot_t do
          if !found & !p.slot[i].valid then
            found := true;
            free := i;
          end;
        end;
        assert found "no free pending slot";
        s.slot[free].valid := true;
        s.slot[free].epoch := p.epoch;
        s.slot[free].stale := false;
        s.slot[free].phase := ARBITRATE;
        for j: slot_t do
          if s.slot[free].phase = ARBITRATE
           & p.slot[j].valid & p.slot[j].phase != FOLLOWER & !answered_now(p, j) then
            if p.slot[j].stale then
              cover "request does not join a stale pending page" true;
            else
              s.slot[free].phase := FOLLOWER;
              s.slot[free].leader := j;
            end;
          end;
        end;
      end;
    end;

    -- Sync. A sync bumps the epoch once every older command has applied
    -- (an address invalidation once the L2 set is clear) and no drain runs.
    -- Syncs that bump together share the bump. A drain ends when the older
    -- epoch's count is zero.
    if (p.warm_sync = DRAIN | p.sync = DRAIN) then
      if epoch_count(p, !p.epoch) = 0 then
        if p.warm_sync = DRAIN then
          s.warm_sync := DONE;
        end;
        if p.sync = DRAIN then
          s.sync := DONE;
        end;
      end;
    else
      if p.warm_sync = WAIT_APPLY
       | (p.sync = WAIT_APPLY & p.applied & !p.inv_read_wait & !p.window_open) then
        assert epoch_count(p, !p.epoch) = 0 "epoch reused while older work is counted in it";
        s.epoch := !p.epoch;
        if p.warm_sync = WAIT_APPLY then
          s.warm_sync := DRAIN;
        end;
        if p.sync = WAIT_APPLY & p.applied & !p.inv_read_wait & !p.window_open then
          s.sync := DRAIN;
        end;
      end;
    end;

    -- Invalidation broadcast, after every other update of the cycle
    if apply then
      s.applied := true;
      s.utlb.valid := false;
      s.pwc_nonleaf.valid := false;
      if p.scope = ADDRESS then
        s.inv_read_wait := true;
        s.inv_age := 0;
        s.window_open := true;
      else
        s.pwc_stage2.valid := false;
      end;
      s.l2_clear := p.scope = GUEST | p.superpage;
      for w: walk_t do
        if s.walk[w].active then
          if s.walk[w].phase = L1_READ | s.walk[w].phase = S2_SECOND then
            cover "invalidation between the stage-2 lookups of one walk" p.scope = GUEST;
          end;
          s.walk[w].stale := true;
        end;
      end;
      for i: slot_t do
        if s.slot[i].valid then
          s.slot[i].stale := true;
        end;
      end;
      if s.install.valid then
        s.install.stale := true;
      end;
      if s.match.valid & s.match.kind != INV_READ then
        s.match.stale := true;
      end;
      if s.l2_fill.valid & s.l2_fill.kind != INV_READ then
        s.l2_fill.stale := true;
      end;
      if s.fill_nonleaf.valid then
        s.fill_nonleaf.stale := true;
      end;
      if s.fill_stage2.valid then
        s.fill_stage2.stale := true;
      end;
    end;

    tidy();
  end;
end;

invariant "no stale result is installed"
  !s.bad_install;

invariant "nothing uses the old mapping once the sync completes"
  s.sync = DONE -> !old_anywhere(s);

liveness "the sync completes"
  s.sync = DONE;

cover "sync completes after a walk was marked stale"
  s.sync = DONE & s.scope = GUEST;
