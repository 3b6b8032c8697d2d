-- Antipolo-LPM lookup pipeline with commit tokens

const
  STAGES: 8;
  ROOT_STAGE: 1;
  NEXT_HOP_STAGE: 4;
  ARRAY_STAGE: 7;
  BLOCK_COUNT: 2;
  DEFERRED_DEPTH: 2;
  COMPLETION_DEPTH: 1;
  EPOCHS: 4;
  -- longest run of lookups before an idle entry cycle
  MAX_RUN: 1;
  -- a cycle to decide the grant, a cycle to take it, then the wait for a gap
  TURN_BOUND: MAX_RUN + 3;
  ALLOC_BOUND: ARRAY_STAGE - ROOT_STAGE;

  -- Each switch breaks one ordering rule. They stay false here, and
  -- make model-bugs turns them on in a copy to show a counterexample.
  BUG_EMPTY_EPOCH_ADVANCES: false;
  BUG_RELEASE_ONE_EPOCH: false;
  BUG_COMMIT_BEFORE_ACK: false;
  BUG_COMMITS_OUT_OF_ORDER: false;
  BUG_WRITE_AT_INJECTION: false;
  BUG_SCRUB_OVER_COMMIT: false;

type
  Stage: 0..STAGES-1;
  Block: 0..BLOCK_COUNT-1;
  Lag: 0..EPOCHS-1;
  Behind: 0..2;
  Engine: enum {ROUTE, ECMP};
  SlotKind: enum {EMPTY, LOOKUP, TOKEN};
  BlockState: enum {B_FREE, B_OWNED, B_LINKED, B_STAGED, B_DEFERRED};
  RouteState: enum {RE_IDLE, RE_ALLOC, RE_WRITE, RE_REQUEST, RE_COMMIT, RE_TURN};
  EcmpState: enum {EE_IDLE, EE_REQUEST, EE_COMMIT, EE_TURN};
  RouteOp: enum {OP_INSERT, OP_DELETE};
  EcmpOp: enum {OP_WRITE_NEXT_HOP, OP_AUDIT};

  -- Lookup epochs are kept as their distance from the current epoch.
  PipeSlot: record
    kind: SlotKind;
    lag: Lag;
    child: Block;
    plain_seen: boolean;
    engine: Engine;
  end;

  -- Behind counts the commits issued to a word that it does not hold yet.
  RootWord: record
    linked: boolean;
    blk: Block;
    behind: Behind;
  end;

var
  pipe: array[Stage] of PipeSlot;
  run: 0..MAX_RUN;

  -- tables
  root: RootWord;
  next_hop_behind: Behind;
  blocks: array[Block] of record state: BlockState; written: boolean; end;

  -- maintenance port state
  root_staged: record valid: boolean; linked: boolean; blk: Block; end;
  next_hop_staged: boolean;
  array_write: record valid: boolean; blk: Block; end;
  scrub: record holding: boolean; copy: RootWord; written_since: boolean; end;

  -- epoch unit
  deferred: array[0..DEFERRED_DEPTH-1] of record lag: Lag; blk: Block; end;
  deferred_count: 0..DEFERRED_DEPTH;

  -- dispatcher, sequencer and completion queue
  order: array[0..1] of Engine;
  order_count: 0..2;
  overtaken: boolean;
  completions: 0..COMPLETION_DEPTH;
  staged_free: record valid: boolean; lag: Lag; blk: Block; end;
  ready_turn: record valid: boolean; engine: Engine; end;
  pending: record valid: boolean; engine: Engine; advance: boolean; end;
  post_pending: boolean;
  turn_wait: 0..TURN_BOUND;
  alloc_wait: 0..ALLOC_BOUND;

  -- engines
  route: record
    state: RouteState;
    link: boolean;
    new_block: Block;
    frees: boolean;
    free_sent: boolean;
    write_pending: boolean;
    ack: boolean;
  end;
  ecmp: record state: EcmpState; end;

-- Pipeline helpers

function lookups_at(lag: Lag): 0..STAGES;
var count: 0..STAGES;
begin
  count := 0;
  for s: Stage do
    if pipe[s].kind = LOOKUP then
      if pipe[s].lag = lag then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function token_before(e: Engine; stage: Stage): boolean;
begin
  return exists s: Stage do
    s < stage & pipe[s].kind = TOKEN & pipe[s].engine = e
  endexists;
end;

-- Tokens that have not reached their bank yet
function tokens_in_flight(e: Engine): 0..STAGES;
var count: 0..STAGES;
begin
  count := 0;
  for s: Stage do
    if pipe[s].kind = TOKEN then
      if pipe[s].engine = e
         & s <= (e = ROUTE ? ROOT_STAGE : NEXT_HOP_STAGE) then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- Epoch helpers

function releasable(lag: Lag): boolean;
begin
  if lag = 0 then
    return false;
  endif;
  if BUG_RELEASE_ONE_EPOCH then
    return lookups_at(lag) = 0;
  endif;
  for older: Lag do
    if older >= lag & lookups_at(older) > 0 then
      return false;
    endif;
  endfor;
  return true;
end;

function epoch_can_advance(): boolean;
begin
  if lookups_at(EPOCHS - 1) > 0 then
    return false;
  endif;
  for i: 0..DEFERRED_DEPTH-1 do
    if i < deferred_count then
      if deferred[i].lag = EPOCHS - 1 then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

procedure advance_epoch();
begin
  assert !staged_free.valid "epoch advanced with a free in the stage";
  for s: Stage do
    if pipe[s].kind = LOOKUP then
      assert pipe[s].lag < EPOCHS - 1 "epoch wrapped onto live lookups";
      pipe[s].lag := pipe[s].lag + 1;
    endif;
  endfor;
  for i: 0..DEFERRED_DEPTH-1 do
    if i < deferred_count then
      assert deferred[i].lag < EPOCHS - 1 "epoch wrapped onto pending frees";
      deferred[i].lag := deferred[i].lag + 1;
    endif;
  endfor;
end;

-- An epoch closed with nothing filed under it, while a newer epoch holds a free
function closed_empty(lag: Lag): boolean;
begin
  if lag = 0 then
    return false;
  endif;
  if exists i: 0..DEFERRED_DEPTH-1 do
       i < deferred_count & deferred[i].lag = lag
     endexists then
    return false;
  endif;
  return exists i: 0..DEFERRED_DEPTH-1 do
    i < deferred_count & deferred[i].lag < lag
  endexists;
end;

function pending_blocks(): 0..BLOCK_COUNT;
var count: 0..BLOCK_COUNT;
begin
  count := 0;
  for b: Block do
    if blocks[b].state = B_DEFERRED then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Sequencer helpers

-- A granted commit waits for its token and requests nothing more.
function waiting(e: Engine): boolean;
begin
  return pending.valid & pending.engine = e;
end;

-- The route engine requests its commit only after its free has left it.
function has_commit(e: Engine): boolean;
begin
  if waiting(e) then
    return false;
  elsif e = ROUTE then
    return route.state = RE_REQUEST & (!route.frees | route.free_sent);
  else
    return ecmp.state = EE_REQUEST;
  endif;
end;

function has_request(e: Engine): boolean;
begin
  if e = ROUTE then
    return has_commit(e) | route.state = RE_TURN;
  else
    return has_commit(e) | ecmp.state = EE_TURN;
  endif;
end;

function frees_something(e: Engine): boolean;
begin
  return e = ROUTE & has_commit(e) & route.frees;
end;

-- Conditions for the turn, apart from the idle entry cycle a token needs.
-- Deferred-free room is not among them, because the frees left through
-- the stage before the request.
function turn_ready(e: Engine): boolean;
begin
  if !has_request(e) | completions = COMPLETION_DEPTH then
    return false;
  endif;
  if !has_commit(e) then
    return true;
  endif;
  if (frees_something(e) | BUG_EMPTY_EPOCH_ADVANCES) & !epoch_can_advance() then
    return false;
  endif;
  return true;
end;

procedure push_order(e: Engine);
begin
  assert order_count < 2 "dispatcher order overflow";
  order[order_count] := e;
  order_count := order_count + 1;
end;

procedure remove_order(e: Engine);
begin
  if order[0] = e then
    if order_count = 2 then
      order[0] := order[1];
    endif;
    overtaken := false;
  else
    -- reachable only with BUG_COMMITS_OUT_OF_ORDER
    assert order_count = 2 & order[1] = e "turn for an engine with no command";
    overtaken := true;
  endif;
  undefine order[order_count - 1];
  order_count := order_count - 1;
end;

-- Route commit write, at the token's stage or, with the bug, at injection
procedure write_root();
begin
  assert root_staged.valid "token reached the root bank with nothing staged";
  root.linked := root_staged.linked;
  if root_staged.linked then
    root.blk := root_staged.blk;
  else
    undefine root.blk;
  endif;
  root.behind := root.behind - 1;
  undefine root_staged;
  root_staged.valid := false;
  if scrub.holding then
    scrub.written_since := true;
    if !BUG_SCRUB_OVER_COMMIT then
      undefine scrub.copy;
    endif;
  endif;
end;

procedure write_next_hop();
begin
  assert next_hop_staged "token reached the next-hop bank with nothing staged";
  next_hop_behind := next_hop_behind - 1;
  next_hop_staged := false;
end;

-- A lookup entering now reads the root as the last issued route commit
-- leaves it, even while that token has not reached the root bank.
function new_lookups_reach(b: Block): boolean;
begin
  if root_staged.valid & route.state = RE_COMMIT then
    return root_staged.linked & root_staged.blk = b;
  endif;
  return root.linked & root.blk = b;
end;

-- Dispatcher

ruleset op: RouteOp do
  rule "dispatch route command"
    route.state = RE_IDLE & !route.write_pending
  ==>
  begin
    push_order(ROUTE);
    route.free_sent := false;
    if op = OP_INSERT then
      route.link := true;
      route.state := RE_ALLOC;
    elsif root.linked then
      assert !root_staged.valid "root staging register in use";
      route.link := false;
      route.frees := true;
      root_staged.valid := true;
      root_staged.linked := false;
      route.state := RE_REQUEST;
    else
      -- completes with NOT_FOUND
      route.state := RE_TURN;
    endif;
  end;
endruleset;

ruleset op: EcmpOp do
  rule "dispatch ecmp command"
    ecmp.state = EE_IDLE
  ==>
  begin
    push_order(ECMP);
    if op = OP_WRITE_NEXT_HOP then
      assert !next_hop_staged "next-hop staging register in use";
      next_hop_staged := true;
      ecmp.state := EE_REQUEST;
    else
      ecmp.state := EE_TURN;
    endif;
  end;
endruleset;

-- One rule firing is one clock cycle. Every decision is taken from the
-- state at the start of the cycle and takes effect at its end.
ruleset arrive: boolean; scrub_go: boolean; busy: boolean; software_reads: boolean do
  rule "clock"
    !(arrive & run = MAX_RUN)
  ==>
  var grant: Engine;
  var granted: boolean;
  var inject: boolean;
  var token_engine: Engine;
  var advance: boolean;
  var posting: boolean;
  var stage_in: boolean;
  var stage_out: boolean;
  var load: boolean;
  var load_engine: Engine;
  var release: boolean;
  var release_index: 0..DEFERRED_DEPTH-1;
  var allocate: boolean;
  var allocated: Block;
  var table_full: boolean;
  var root_written: boolean;
  var next_hop_written: boolean;
  var array_written: boolean;
  var bank_free: boolean;
  begin
    -- Take the grant decided in the previous cycle
    granted := false;
    undefine grant;
    if ready_turn.valid then
      assert has_request(ready_turn.engine) "request withdrawn before its grant";
      granted := true;
      grant := ready_turn.engine;
    endif;

    -- Inject a granted token in an idle entry cycle
    inject := pending.valid & !arrive;
    undefine token_engine;
    advance := false;
    if inject then
      token_engine := pending.engine;
      advance := pending.advance | BUG_EMPTY_EPOCH_ADVANCES;
    endif;
    posting := post_pending;

    -- Move a free through the one-entry stage
    stage_out := staged_free.valid & deferred_count < DEFERRED_DEPTH;
    stage_in := order_count > 0 & !pending.valid & !staged_free.valid;
    if stage_in then
      stage_in := order[0] = ROUTE & route.state = RE_REQUEST & route.frees & !route.free_sent;
    endif;

    -- Decide the next grant from the state of this cycle
    load := false;
    undefine load_engine;
    if order_count > 0 & !granted & !pending.valid & !staged_free.valid & !stage_in
       & !post_pending then
      if turn_ready(order[0]) then
        load := true;
        load_engine := order[0];
      elsif BUG_COMMITS_OUT_OF_ORDER & order_count = 2 then
        if turn_ready(order[1]) & has_commit(order[1]) then
          load := true;
          load_engine := order[1];
        endif;
      endif;
    endif;

    -- Bound the wait of a ready turn
    if order_count > 0 & !inject & !(granted & !has_commit(grant))
       & (has_request(order[0]) | pending.valid)
       & completions < COMPLETION_DEPTH & !post_pending then
      if turn_wait = TURN_BOUND then
        error "a command waits longer than the turn bound";
      endif;
      turn_wait := turn_wait + 1;
    else
      turn_wait := 0;
    endif;

    -- Pick one release
    release := false;
    undefine release_index;
    for i: 0..DEFERRED_DEPTH-1 do
      if !release & i < deferred_count then
        if releasable(deferred[i].lag) then
          release := true;
          release_index := i;
        endif;
      endif;
    endfor;

    -- Allocate from the lowest free block
    allocate := false;
    table_full := false;
    undefine allocated;
    if route.state = RE_ALLOC then
      for b: Block do
        if !allocate & blocks[b].state = B_FREE then
          allocate := true;
          allocated := b;
        endif;
      endfor;
      if !allocate & pending_blocks() = 0 then
        table_full := true;
      endif;
      if !allocate & !table_full then
        if alloc_wait = ALLOC_BOUND then
          error "an allocation waits longer than the allocation bound";
        endif;
        alloc_wait := alloc_wait + 1;
      else
        alloc_wait := 0;
      endif;
    endif;

    -- Read the root bank
    root_written := false;
    if pipe[ROOT_STAGE].kind = LOOKUP then
      if root.behind != (token_before(ROUTE, ROOT_STAGE) ? 1 : 0) then
        error "a lookup reads a root entry of another version";
      endif;
      undefine pipe[ROOT_STAGE].child;
      if root.linked then
        if blocks[root.blk].state != B_LINKED & blocks[root.blk].state != B_STAGED
           & blocks[root.blk].state != B_DEFERRED then
          error "a lookup reads a root entry that links a freed block";
        endif;
        pipe[ROOT_STAGE].child := root.blk;
      endif;
    elsif pipe[ROOT_STAGE].kind = TOKEN & pipe[ROOT_STAGE].engine = ROUTE then
      if !BUG_WRITE_AT_INJECTION then
        write_root();
      endif;
      root_written := true;
    elsif scrub_go & !scrub.holding then
      scrub.holding := true;
      scrub.copy := root;
      scrub.written_since := false;
    elsif scrub_go & scrub.holding then
      -- write back only if no commit landed since the scrub read
      if !scrub.written_since | BUG_SCRUB_OVER_COMMIT then
        root := scrub.copy;
      endif;
      undefine scrub;
      scrub.holding := false;
    endif;

    -- Read the next-hop bank
    next_hop_written := false;
    if pipe[NEXT_HOP_STAGE].kind = LOOKUP then
      if next_hop_behind != (token_before(ECMP, NEXT_HOP_STAGE) ? 1 : 0) then
        error "a lookup reads a next-hop entry of another version";
      endif;
    elsif pipe[NEXT_HOP_STAGE].kind = TOKEN & pipe[NEXT_HOP_STAGE].engine = ECMP then
      if !BUG_WRITE_AT_INJECTION then
        write_next_hop();
      endif;
      next_hop_written := true;
    endif;

    -- Read the result-array bank
    array_written := false;
    bank_free := true;
    if pipe[ARRAY_STAGE].kind = LOOKUP then
      -- Check for an empty epoch at the last read and not as an invariant, so that with
      -- the release rule also broken the block released under the lookup is reported first.
      if closed_empty(pipe[ARRAY_STAGE].lag) then
        error "a lookup retires from an empty epoch with a free filed behind it";
      endif;
      if !isundefined(pipe[ARRAY_STAGE].child) then
        bank_free := false;
        alias b: pipe[ARRAY_STAGE].child do
          if blocks[b].state != B_LINKED & blocks[b].state != B_STAGED
             & blocks[b].state != B_DEFERRED then
            error "a lookup reads a freed block";
          endif;
          if !blocks[b].written then
            error "a lookup reads a child that was not written";
          endif;
        endalias;
      endif;
    endif;
    if bank_free & !busy & array_write.valid then
      blocks[array_write.blk].written := true;
      undefine array_write;
      array_write.valid := false;
      array_written := true;
    endif;

    -- Route engine
    switch route.state
    case RE_ALLOC:
      if allocate then
        blocks[allocated].state := B_OWNED;
        blocks[allocated].written := false;
        route.new_block := allocated;
        route.frees := root.linked;
        array_write.valid := true;
        array_write.blk := allocated;
        route.write_pending := true;
        if BUG_COMMIT_BEFORE_ACK then
          root_staged.valid := true;
          root_staged.linked := true;
          root_staged.blk := allocated;
          route.state := RE_REQUEST;
        else
          route.state := RE_WRITE;
        endif;
      elsif table_full then
        route.state := RE_TURN;
      endif;
    case RE_WRITE:
      if route.ack then
        assert !root_staged.valid "root staging register in use";
        root_staged.valid := true;
        root_staged.linked := true;
        root_staged.blk := route.new_block;
        route.state := RE_REQUEST;
      endif;
    case RE_COMMIT:
      if root_written then
        undefine route;
        route.state := RE_IDLE;
        route.write_pending := false;
        route.ack := false;
      endif;
    else
    endswitch;
    if route.ack then
      route.ack := false;
    endif;
    if array_written then
      route.ack := true;
      route.write_pending := false;
    endif;

    -- ECMP manager
    if ecmp.state = EE_COMMIT & next_hop_written then
      ecmp.state := EE_IDLE;
    endif;

    -- Post the completion from a register
    if posting then
      completions := completions + 1;
      post_pending := false;
    endif;

    -- End a tokenless turn at its grant, or hold the token of a commit
    if granted then
      if !has_commit(grant) then
        remove_order(grant);
        post_pending := true;
        if grant = ROUTE then
          undefine route;
          route.state := RE_IDLE;
          route.write_pending := false;
          route.ack := false;
        else
          ecmp.state := EE_IDLE;
        endif;
      else
        pending.advance := frees_something(grant);
        pending.valid := true;
        pending.engine := grant;
      endif;
    endif;

    -- Inject: link the new block, advance the epoch and end the turn
    if inject then
      remove_order(token_engine);
      post_pending := true;
      undefine pending;
      pending.valid := false;
      if token_engine = ROUTE then
        if route.link then
          blocks[route.new_block].state := B_LINKED;
        endif;
        root.behind := root.behind + 1;
        if scrub.holding & !isundefined(scrub.copy.behind) then
          if scrub.copy.behind < 2 then
            scrub.copy.behind := scrub.copy.behind + 1;
          endif;
        endif;
        route.state := RE_COMMIT;
      else
        for s: Stage do
          if pipe[s].kind = LOOKUP then
            if pipe[s].lag = 0 then
              pipe[s].plain_seen := true;
            endif;
          endif;
        endfor;
        next_hop_behind := next_hop_behind + 1;
        ecmp.state := EE_COMMIT;
      endif;
      if advance then
        advance_epoch();
      endif;
    endif;

    undefine ready_turn;
    ready_turn.valid := load;
    if load then
      ready_turn.engine := load_engine;
    endif;

    -- Release one free
    if release then
      blocks[deferred[release_index].blk].state := B_FREE;
      for j: 0..DEFERRED_DEPTH-1 do
        if j >= release_index & j + 1 < deferred_count then
          deferred[j] := deferred[j + 1];
        endif;
      endfor;
      undefine deferred[deferred_count - 1];
      deferred_count := deferred_count - 1;
    endif;

    -- File the staged free under the epoch stamped at its entry
    if stage_out then
      blocks[staged_free.blk].state := B_DEFERRED;
      deferred[deferred_count].lag := staged_free.lag;
      deferred[deferred_count].blk := staged_free.blk;
      deferred_count := deferred_count + 1;
      undefine staged_free;
      staged_free.valid := false;
    endif;
    if stage_in then
      staged_free.valid := true;
      staged_free.lag := 0;
      staged_free.blk := root.blk;
      blocks[root.blk].state := B_STAGED;
      route.free_sent := true;
    endif;

    if software_reads & completions > 0 then
      completions := completions - 1;
    endif;

    -- Shift the pipeline and fill the entry stage
    for s: Stage do
      if s < STAGES - 1 then
        pipe[STAGES - 1 - s] := pipe[STAGES - 2 - s];
      endif;
    endfor;
    undefine pipe[0];
    if arrive then
      if overtaken then
        error "a lookup sees a commit whose earlier command has not committed";
      endif;
      pipe[0].kind := LOOKUP;
      pipe[0].lag := 0;
      pipe[0].plain_seen := false;
      run := run + 1;
    else
      run := 0;
      if inject then
        pipe[0].kind := TOKEN;
        pipe[0].engine := token_engine;
        if BUG_WRITE_AT_INJECTION then
          if token_engine = ROUTE then
            write_root();
          else
            write_next_hop();
          endif;
        endif;
      else
        pipe[0].kind := EMPTY;
      endif;
    endif;
  end;
endruleset;

startstate "reset"
begin
  for s: Stage do
    undefine pipe[s];
    pipe[s].kind := EMPTY;
  endfor;
  run := 0;

  root.linked := true;
  root.blk := 0;
  root.behind := 0;
  next_hop_behind := 0;
  for b: Block do
    blocks[b].state := B_FREE;
    blocks[b].written := false;
  endfor;
  blocks[0].state := B_LINKED;
  blocks[0].written := true;

  undefine root_staged;
  root_staged.valid := false;
  next_hop_staged := false;
  undefine array_write;
  array_write.valid := false;
  undefine scrub;
  scrub.holding := false;

  undefine deferred;
  deferred_count := 0;
  undefine order;
  order_count := 0;
  overtaken := false;
  completions := 0;
  undefine staged_free;
  staged_free.valid := false;
  undefine ready_turn;
  ready_turn.valid := false;
  undefine pending;
  pending.valid := false;
  post_pending := false;
  turn_wait := 0;
  alloc_wait := 0;

  undefine route;
  route.state := RE_IDLE;
  route.write_pending := false;
  route.ack := false;
  ecmp.state := EE_IDLE;
end;

-- Ownership

invariant "a free block is linked for new lookups"
  forall b: Block do
    (blocks[b].state = B_FREE | blocks[b].state = B_OWNED)
    -> !new_lookups_reach(b)
  endforall;

invariant "a block is held by nobody"
  forall b: Block do
    (blocks[b].state = B_OWNED
     -> (route.state = RE_WRITE | route.state = RE_REQUEST) & route.new_block = b)
    & (blocks[b].state = B_LINKED -> new_lookups_reach(b))
    & (blocks[b].state = B_STAGED -> staged_free.valid & staged_free.blk = b)
    & (blocks[b].state = B_DEFERRED
       -> exists i: 0..DEFERRED_DEPTH-1 do
            i < deferred_count & deferred[i].blk = b
          endexists)
  endforall;

invariant "a block is reused while an older lookup can read it"
  forall s: Stage do
    (s > ROOT_STAGE & pipe[s].kind = LOOKUP & !isundefined(pipe[s].child))
    -> (blocks[pipe[s].child].state = B_LINKED
        | blocks[pipe[s].child].state = B_STAGED
        | blocks[pipe[s].child].state = B_DEFERRED)
  endforall;

invariant "one token per engine in flight"
  tokens_in_flight(ROUTE) <= 1 & tokens_in_flight(ECMP) <= 1;

-- Deadlock

liveness "every command completes"
  order_count = 0;

-- Cases the run must reach

cover "empty epoch: plain commit, then a freeing commit, during one lookup"
  exists s: Stage do
    pipe[s].kind = LOOKUP & pipe[s].plain_seen & pipe[s].lag > 0
  endexists;

cover "later command of the other engine waits for its turn"
  order_count = 2 & has_request(order[1]) & !has_request(order[0]);

cover "both engines have a token in flight"
  tokens_in_flight(ROUTE) = 1 & tokens_in_flight(ECMP) = 1;

cover "a lookup reads the old root while the token is behind it"
  pipe[ROOT_STAGE].kind = LOOKUP & token_before(ROUTE, ROOT_STAGE);

cover "child write waits at a busy bank"
  route.state = RE_WRITE & array_write.valid
  & pipe[ARRAY_STAGE].kind = LOOKUP & !isundefined(pipe[ARRAY_STAGE].child);

cover "scrub write-back dropped after a commit"
  scrub.holding & scrub.written_since;

cover "allocation waits for pending frees"
  route.state = RE_ALLOC & pending_blocks() > 0
  & !(exists b: Block do blocks[b].state = B_FREE endexists);

cover "a lookup reads a deferred block"
  exists s: Stage do
    s > ROOT_STAGE & pipe[s].kind = LOOKUP & !isundefined(pipe[s].child)
    & blocks[pipe[s].child].state = B_DEFERRED
  endexists;

cover "turn waits for completion queue space"
  order_count > 0 & has_request(order[0]) & completions = COMPLETION_DEPTH;
