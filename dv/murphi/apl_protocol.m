-- Antipolo-LPM commit and reclamation protocol

const
  BLOCK_COUNT: 2;
  RESERVE_BLOCKS: 1;
  RULE_COUNT: 2;
  LOOKUP_SLOTS: 2;
  DEFERRED_DEPTH: 3;
  COMPLETION_DEPTH: 1;
  EPOCHS: 4;

  -- Each switch breaks one ordering rule. They stay false here, and
  -- make model-bugs turns them on in a copy to show a counterexample.
  BUG_EMPTY_EPOCH_ADVANCES: false;
  BUG_RELEASE_ONE_EPOCH: false;
  BUG_COMMIT_BEFORE_ACK: false;
  BUG_REMOVE_BEFORE_ACK: false;
  BUG_COMMITS_OUT_OF_ORDER: false;
  BUG_RULE_ID_IMMEDIATE: false;

type
  Block: scalarset(BLOCK_COUNT);
  RuleId: scalarset(RULE_COUNT);
  Slot: 0..1;
  Lag: 0..EPOCHS-1;
  LookupCount: 0..LOOKUP_SLOTS;
  LookupIndex: 0..LOOKUP_SLOTS-1;
  DeferredCount: 0..DEFERRED_DEPTH;
  DeferredIndex: 0..DEFERRED_DEPTH-1;
  Engine: enum {ROUTE, ACL};
  Action: enum {PERMIT, DENY};

  BlockState: enum {B_FREE, B_OWNED, B_LINKED, B_DEFERRED};
  RuleState: enum {R_ABSENT, R_PRESENT, R_DEFERRED};
  FreeKind: enum {F_NONE, F_BLOCK, F_RULE};
  RouteOp: enum {OP_INSERT, OP_DELETE_UNLINK, OP_DELETE_SHRINK};
  RouteState: enum {RE_IDLE, RE_ALLOC, RE_WRITE, RE_COMMIT, RE_TURN};
  AclState: enum {AE_IDLE, AE_WAIT_ID, AE_WRITE, AE_COMMIT, AE_TURN};

  MessageKind: enum {
    M_ALLOC, M_GRANT, M_FULL, M_WRITE, M_ACK, M_REQUEST,
    M_TURN_DONE, M_COMMITTED, M_FREE, M_RULE_FREE
  };

  -- An empty channel has every field undefined.
  Message: record
    kind: MessageKind;
    reserve: boolean;
    commit: boolean;
    free: FreeKind;
    blk: Block;
    id: RuleId;
    action: Action;
    slot: Slot;
  end;

  -- Epochs are kept as their distance from the current epoch (lag 0), which
  -- is the 2-bit epoch with its wrap and no absolute value.
  Lookup: record
    lag: Lag;
    child: Block;
    id: RuleId;
    action: Action;
    plain_seen: boolean;
  end;

  DeferredEntry: record
    lag: Lag;
    free: FreeKind;
    blk: Block;
    id: RuleId;
  end;

var
  -- route tables
  root: record linked: boolean; blk: Block; end;
  blocks: array[Block] of record state: BlockState; written: boolean; end;

  -- ACL tables
  slots: array[Slot] of record id: RuleId; action: Action; end;
  rule_table: array[RuleId] of record action: Action; end;
  rule_state: array[RuleId] of RuleState;

  -- lookups in flight, oldest first
  lookups: array[LookupIndex] of Lookup;
  lookup_count: LookupCount;

  -- epoch unit
  deferred: array[DeferredIndex] of DeferredEntry;
  deferred_count: DeferredCount;

  -- dispatcher order and commit sequencer
  order: array[0..1] of Engine;
  order_count: 0..2;
  overtaken: boolean;
  requests: array[Engine] of Message;
  completions: 0..COMPLETION_DEPTH;

  -- engines and allocator
  route: record
    state: RouteState;
    link: boolean;
    new_block: Block;
    write_pending: boolean;
  end;
  acl: record
    state: AclState;
    delete: boolean;
    id: RuleId;
    action: Action;
    slot: Slot;
    moving: boolean;
    table_pending: boolean;
    move_pending: boolean;
  end;
  allocator: record waiting: boolean; reserve: boolean; end;

  -- Bank write queues. A write waits here until the bank has a free cycle,
  -- so any delay is possible. Other messages cannot be overtaken and are
  -- delivered in the step that sends them.
  node_bank_in: Message;
  rule_bank_in: Message;
  bucket_bank_in: array[Slot] of Message;

-- Message helpers

function empty(var channel: Message): boolean;
begin
  return isundefined(channel.kind);
end;

procedure post(var channel: Message; message: Message);
begin
  assert empty(channel) "message sent into a full channel";
  channel := message;
end;

function message_of(kind: MessageKind): Message;
var message: Message;
begin
  undefine message;
  message.kind := kind;
  return message;
end;

-- Epoch helpers

function lookups_at(lag: Lag): LookupCount;
var count: LookupCount;
begin
  count := 0;
  for i: LookupIndex do
    if i < lookup_count & lookups[i].lag = lag then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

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

-- Epoch E+1 mod 4 is the one at lag 3.
function epoch_can_advance(): boolean;
begin
  if lookups_at(EPOCHS - 1) > 0 then
    return false;
  endif;
  for i: DeferredIndex do
    if i < deferred_count & deferred[i].lag = EPOCHS - 1 then
      return false;
    endif;
  endfor;
  return true;
end;

procedure advance_epoch();
begin
  for i: LookupIndex do
    if i < lookup_count then
      assert lookups[i].lag < EPOCHS - 1 "epoch wrapped onto live lookups";
      lookups[i].lag := lookups[i].lag + 1;
    endif;
  endfor;
  for i: DeferredIndex do
    if i < deferred_count then
      assert deferred[i].lag < EPOCHS - 1 "epoch wrapped onto pending frees";
      deferred[i].lag := deferred[i].lag + 1;
    endif;
  endfor;
end;

-- Allocator helpers

function free_blocks(): 0..BLOCK_COUNT;
var count: 0..BLOCK_COUNT;
begin
  count := 0;
  for b: Block do
    if blocks[b].state = B_FREE then
      count := count + 1;
    endif;
  endfor;
  return count;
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

function can_take(reserve: boolean): boolean;
begin
  return reserve ? free_blocks() > 0 : free_blocks() > RESERVE_BLOCKS;
end;

function other(s: Slot): Slot;
begin
  return 1 - s;
end;

-- Dispatcher order and sequencer requests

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

procedure sequencer_receive(e: Engine; message: Message);
begin
  if message.kind != M_REQUEST | !empty(requests[e]) then
    error "sequencer: unexpected request";
  endif;
  if !(exists i: 0..1 do i < order_count & order[i] = e endexists) then
    error "sequencer: request from an engine with no command";
  endif;
  requests[e] := message;
end;

-- Route engine

procedure route_idle();
var pending: boolean;
begin
  pending := route.write_pending;
  undefine route;
  route.state := RE_IDLE;
  route.write_pending := pending;
end;

-- The staged commit word is the new root entry (route.link and
-- route.new_block). The array it replaces goes with the request.
procedure route_request_commit();
var message: Message;
begin
  message := message_of(M_REQUEST);
  message.commit := true;
  if root.linked then
    message.free := F_BLOCK;
    message.blk := root.blk;
  else
    message.free := F_NONE;
  endif;
  route.state := RE_COMMIT;
  sequencer_receive(ROUTE, message);
end;

procedure request_turn(e: Engine);
var message: Message;
begin
  message := message_of(M_REQUEST);
  message.commit := false;
  message.free := F_NONE;
  sequencer_receive(e, message);
end;

procedure route_receive(message: Message);
var write: Message;
begin
  switch message.kind
  case M_GRANT:
    if route.state != RE_ALLOC then
      error "route engine: unexpected grant";
    endif;
    route.new_block := message.blk;
    write := message_of(M_WRITE);
    write.blk := route.new_block;
    post(node_bank_in, write);
    route.write_pending := true;
    if BUG_COMMIT_BEFORE_ACK then
      route_request_commit();
    else
      route.state := RE_WRITE;
    endif;

  case M_FULL:
    -- completes with TABLE_FULL, nothing was taken
    if route.state != RE_ALLOC then
      error "route engine: unexpected table full";
    endif;
    route.state := RE_TURN;
    request_turn(ROUTE);

  case M_ACK:
    if !route.write_pending then
      error "route engine: unexpected write ack";
    endif;
    route.write_pending := false;
    if route.state = RE_WRITE then
      route_request_commit();
    endif;

  case M_COMMITTED:
    if route.state != RE_COMMIT then
      error "route engine: unexpected commit written";
    endif;
    route_idle();

  case M_TURN_DONE:
    if route.state != RE_TURN then
      error "route engine: unexpected turn done";
    endif;
    route_idle();

  else
    error "route engine: unexpected message";
  endswitch;
end;

-- ACL engine

procedure acl_idle();
var move_pending: boolean;
begin
  move_pending := acl.move_pending;
  undefine acl;
  acl.state := AE_IDLE;
  acl.table_pending := false;
  acl.move_pending := move_pending;
end;

-- The staged commit word is acl.slot with acl.id and acl.action, or an
-- invalid slot for a delete.
procedure acl_try_commit();
var message: Message;
begin
  if acl.state = AE_WRITE & !acl.table_pending
     & (!acl.move_pending | BUG_REMOVE_BEFORE_ACK) then
    message := message_of(M_REQUEST);
    message.commit := true;
    message.free := F_NONE;
    acl.state := AE_COMMIT;
    sequencer_receive(ACL, message);
  endif;
end;

-- Write the rule-table entry, and if the target slot is taken, copy its
-- rule to the other slot as well.
procedure acl_start_insert();
var message: Message;
begin
  message := message_of(M_WRITE);
  message.id := acl.id;
  message.action := acl.action;
  post(rule_bank_in, message);
  acl.table_pending := true;

  if isundefined(slots[acl.slot].id) then
    acl.moving := false;
  else
    assert isundefined(slots[other(acl.slot)].id) "no slot for the displaced rule";
    message := message_of(M_WRITE);
    message.id := slots[acl.slot].id;
    message.action := slots[acl.slot].action;
    post(bucket_bank_in[other(acl.slot)], message);
    acl.moving := true;
    acl.move_pending := true;
  endif;

  acl.state := AE_WRITE;
end;

procedure acl_receive(message: Message);
begin
  switch message.kind
  case M_ACK:
    if isundefined(message.slot) then
      if !acl.table_pending then
        error "acl engine: unexpected rule-table ack";
      endif;
      acl.table_pending := false;
    else
      if !acl.move_pending then
        error "acl engine: unexpected move ack";
      endif;
      acl.move_pending := false;
    endif;
    acl_try_commit();

  case M_COMMITTED:
    if acl.state != AE_COMMIT then
      error "acl engine: unexpected commit written";
    endif;
    acl_idle();

  case M_TURN_DONE:
    if acl.state != AE_TURN then
      error "acl engine: unexpected turn done";
    endif;
    acl_idle();

  case M_RULE_FREE:
    if rule_state[message.id] != R_DEFERRED then
      error "acl engine: release of a rule id that was not pending";
    endif;
    rule_state[message.id] := R_ABSENT;
    if acl.state = AE_WAIT_ID then
      if acl.id = message.id then
        acl_start_insert();
      endif;
    endif;

  else
    error "acl engine: unexpected message";
  endswitch;
end;

-- Allocator

procedure allocator_receive(message: Message);
begin
  switch message.kind
  case M_ALLOC:
    if allocator.waiting then
      error "allocator: second request";
    endif;
    allocator.waiting := true;
    allocator.reserve := message.reserve;

  case M_FREE:
    if blocks[message.blk].state != B_DEFERRED then
      error "allocator: free of a block that was not pending";
    endif;
    blocks[message.blk].state := B_FREE;

  else
    error "allocator: unexpected message";
  endswitch;
end;

-- Commit sequencer

function turn_ready(e: Engine): boolean;
begin
  if !requests[e].commit then
    return true;
  endif;
  if (requests[e].free != F_NONE | BUG_EMPTY_EPOCH_ADVANCES)
     & !epoch_can_advance() then
    return false;
  endif;
  if requests[e].free = F_BLOCK
     | (requests[e].free = F_RULE & !BUG_RULE_ID_IMMEDIATE) then
    return deferred_count < DEFERRED_DEPTH;
  endif;
  return true;
end;

procedure file_block(b: Block);
begin
  deferred[deferred_count].lag := 0;
  deferred[deferred_count].free := F_BLOCK;
  deferred[deferred_count].blk := b;
  deferred_count := deferred_count + 1;
end;

procedure file_rule(id: RuleId);
begin
  deferred[deferred_count].lag := 0;
  deferred[deferred_count].free := F_RULE;
  deferred[deferred_count].id := id;
  deferred_count := deferred_count + 1;
end;

-- Lookups that enter after this step see the new root entry.
procedure apply_route_commit(request: Message);
begin
  if root.linked then
    assert request.free = F_BLOCK & request.blk = root.blk "route commit frees the wrong array";
    blocks[root.blk].state := B_DEFERRED;
    file_block(root.blk);
  endif;
  if route.link then
    blocks[route.new_block].state := B_LINKED;
    root.linked := true;
    root.blk := route.new_block;
  else
    root.linked := false;
    undefine root.blk;
  endif;
end;

procedure apply_acl_commit();
begin
  if acl.delete then
    undefine slots[acl.slot];
    if BUG_RULE_ID_IMMEDIATE then
      rule_state[acl.id] := R_ABSENT;
    else
      rule_state[acl.id] := R_DEFERRED;
      file_rule(acl.id);
    endif;
  else
    slots[acl.slot].id := acl.id;
    slots[acl.slot].action := acl.action;
    rule_state[acl.id] := R_PRESENT;
  endif;
end;

procedure remove_deferred(i: DeferredIndex);
begin
  for j: DeferredIndex do
    if j >= i & j + 1 < deferred_count then
      deferred[j] := deferred[j + 1];
    endif;
  endfor;
  undefine deferred[deferred_count - 1];
  deferred_count := deferred_count - 1;
end;

-- Dispatcher

ruleset op: RouteOp do
  rule "dispatch route command"
    route.state = RE_IDLE & !route.write_pending
  ==>
  var message: Message;
  begin
    push_order(ROUTE);
    if op = OP_INSERT | root.linked & op = OP_DELETE_SHRINK then
      -- a delete that shrinks the array may take the reserve
      route.link := true;
      route.state := RE_ALLOC;
      message := message_of(M_ALLOC);
      message.reserve := op = OP_DELETE_SHRINK;
      allocator_receive(message);
    elsif root.linked then
      route.link := false;
      route_request_commit();
    else
      -- completes with NOT_FOUND
      route.state := RE_TURN;
      request_turn(ROUTE);
    endif;
  end;
endruleset;

ruleset id: RuleId; a: Action; s: Slot do
  rule "dispatch acl insert"
    acl.state = AE_IDLE & !acl.move_pending
  ==>
  begin
    push_order(ACL);
    acl.delete := false;
    acl.id := id;
    acl.action := a;
    acl.slot := s;
    switch rule_state[id]
    case R_PRESENT:
      -- completes with EXISTS
      undefine acl.action;
      undefine acl.slot;
      acl.state := AE_TURN;
      request_turn(ACL);
    case R_DEFERRED:
      acl.state := AE_WAIT_ID;
    case R_ABSENT:
      acl_start_insert();
    endswitch;
  end;
endruleset;

ruleset id: RuleId do
  rule "dispatch acl delete"
    acl.state = AE_IDLE & !acl.move_pending
  ==>
  var message: Message;
  begin
    push_order(ACL);
    acl.delete := true;
    acl.id := id;
    if rule_state[id] = R_PRESENT then
      for s: Slot do
        if !isundefined(slots[s].id) then
          if slots[s].id = id then
            acl.slot := s;
          endif;
        endif;
      endfor;
      message := message_of(M_REQUEST);
      message.commit := true;
      message.free := F_RULE;
      message.id := id;
      acl.state := AE_COMMIT;
      sequencer_receive(ACL, message);
    else
      -- completes with NOT_FOUND
      acl.state := AE_TURN;
      request_turn(ACL);
    endif;
  end;
endruleset;

-- Allocator

ruleset b: Block do
  rule "allocator grants block"
    allocator.waiting & blocks[b].state = B_FREE & can_take(allocator.reserve)
  ==>
  var message: Message;
  begin
    blocks[b].state := B_OWNED;
    blocks[b].written := false;
    allocator.waiting := false;
    undefine allocator.reserve;
    message := message_of(M_GRANT);
    message.blk := b;
    route_receive(message);
  end;
endruleset;

-- A failing allocation waits while frees for this allocator are pending.
rule "allocator reports table full"
  allocator.waiting & !can_take(allocator.reserve) & pending_blocks() = 0
==>
begin
  allocator.waiting := false;
  undefine allocator.reserve;
  route_receive(message_of(M_FULL));
end;

-- Banks

rule "node bank writes block"
  !empty(node_bank_in)
==>
begin
  if node_bank_in.kind != M_WRITE then
    error "node bank: unexpected message";
  endif;
  blocks[node_bank_in.blk].written := true;
  undefine node_bank_in;
  route_receive(message_of(M_ACK));
end;

rule "rule bank writes entry"
  !empty(rule_bank_in)
==>
begin
  if rule_bank_in.kind != M_WRITE then
    error "rule bank: unexpected message";
  endif;
  rule_table[rule_bank_in.id].action := rule_bank_in.action;
  undefine rule_bank_in;
  acl_receive(message_of(M_ACK));
end;

ruleset s: Slot do
  rule "bucket bank writes copy"
    !empty(bucket_bank_in[s])
  ==>
  var message: Message;
  begin
    if bucket_bank_in[s].kind != M_WRITE then
      error "bucket bank: unexpected message";
    endif;
    if !isundefined(slots[s].id) then
      error "bucket bank: copy written over a live slot";
    endif;
    slots[s].id := bucket_bank_in[s].id;
    slots[s].action := bucket_bank_in[s].action;
    undefine bucket_bank_in[s];
    message := message_of(M_ACK);
    message.slot := s;
    acl_receive(message);
  end;
endruleset;

-- One rule is one cycle with no lookup at entry: inject the token, file the
-- frees, advance the epoch and post the completion together. The engine
-- hears that the commit is written when the token reaches the bank, which
-- this model does not delay.
ruleset e: Engine do
  rule "sequencer grants turn"
    !empty(requests[e])
    & (order[0] = e | BUG_COMMITS_OUT_OF_ORDER & requests[e].commit)
    & completions < COMPLETION_DEPTH
    & turn_ready(e)
  ==>
  var request: Message;
  var frees: boolean;
  begin
    request := requests[e];
    undefine requests[e];
    remove_order(e);
    completions := completions + 1;

    if !request.commit then
      if e = ROUTE then
        route_receive(message_of(M_TURN_DONE));
      else
        acl_receive(message_of(M_TURN_DONE));
      endif;
    else
      frees := request.free != F_NONE;
      if !frees then
        for i: LookupIndex do
          if i < lookup_count & lookups[i].lag = 0 then
            lookups[i].plain_seen := true;
          endif;
        endfor;
      endif;

      -- file under the epoch before the advance
      if e = ROUTE then
        apply_route_commit(request);
      else
        apply_acl_commit();
      endif;
      if frees | BUG_EMPTY_EPOCH_ADVANCES then
        advance_epoch();
      endif;

      if e = ROUTE then
        route_receive(message_of(M_COMMITTED));
      else
        acl_receive(message_of(M_COMMITTED));
      endif;
    endif;
  end;
endruleset;

rule "software reads completion"
  completions > 0
==>
begin
  completions := completions - 1;
end;

-- Epoch unit

ruleset i: DeferredIndex do
  rule "epoch unit releases free"
    i < deferred_count & releasable(deferred[i].lag)
  ==>
  var message: Message;
  begin
    if deferred[i].free = F_BLOCK then
      message := message_of(M_FREE);
      message.blk := deferred[i].blk;
      remove_deferred(i);
      allocator_receive(message);
    else
      message := message_of(M_RULE_FREE);
      message.id := deferred[i].id;
      remove_deferred(i);
      acl_receive(message);
    endif;
  end;
endruleset;

-- Lookups

procedure enter_lookup(hit: boolean; s: Slot);
begin
  if overtaken then
    error "a lookup sees a commit whose earlier command has not committed";
  endif;
  alias l: lookups[lookup_count] do
    undefine l;
    l.lag := 0;
    l.plain_seen := false;
    if root.linked then
      l.child := root.blk;
    endif;
    if hit then
      l.id := slots[s].id;
      l.action := slots[s].action;
    endif;
  endalias;
  lookup_count := lookup_count + 1;
end;

rule "lookup enters, no acl hit"
  lookup_count < LOOKUP_SLOTS
==>
begin
  enter_lookup(false, 0);
end;

ruleset s: Slot do
  rule "lookup enters, acl hit"
    lookup_count < LOOKUP_SLOTS & !isundefined(slots[s].id)
  ==>
  begin
    enter_lookup(true, s);
  end;
endruleset;

-- The oldest lookup does its last read and leaves. Its reads are checked by
-- the invariants on every state while it is in flight.
rule "lookup leaves"
  lookup_count > 0
==>
begin
  for i: LookupIndex do
    if i + 1 < lookup_count then
      lookups[i] := lookups[i + 1];
    endif;
  endfor;
  undefine lookups[lookup_count - 1];
  lookup_count := lookup_count - 1;
end;

-- Start with one route array linked and one rule in slot 0

ruleset b: Block; id: RuleId do
  startstate "reset"
  begin
    undefine root;
    for x: Block do
      blocks[x].state := B_FREE;
      blocks[x].written := false;
    endfor;
    root.linked := true;
    root.blk := b;
    blocks[b].state := B_LINKED;
    blocks[b].written := true;

    undefine slots;
    undefine rule_table;
    for x: RuleId do
      rule_state[x] := R_ABSENT;
    endfor;
    slots[0].id := id;
    slots[0].action := PERMIT;
    rule_table[id].action := PERMIT;
    rule_state[id] := R_PRESENT;

    undefine lookups;
    lookup_count := 0;
    undefine deferred;
    deferred_count := 0;

    undefine order;
    order_count := 0;
    overtaken := false;
    undefine requests;
    completions := 0;

    undefine route;
    route.state := RE_IDLE;
    route.write_pending := false;
    undefine acl;
    acl.state := AE_IDLE;
    acl.table_pending := false;
    acl.move_pending := false;
    allocator.waiting := false;
    undefine allocator.reserve;

    undefine node_bank_in;
    undefine rule_bank_in;
    undefine bucket_bank_in;
  end;
endruleset;

-- Ownership

invariant "a free block is still linked"
  forall b: Block do
    (blocks[b].state = B_FREE | blocks[b].state = B_OWNED)
    -> !(root.linked & root.blk = b)
  endforall;

invariant "a block is held by nobody"
  forall b: Block do
    (blocks[b].state = B_OWNED
     -> (route.state = RE_WRITE | route.state = RE_COMMIT) & route.new_block = b)
    & (blocks[b].state = B_LINKED -> root.linked & root.blk = b)
    & (blocks[b].state = B_DEFERRED
       -> exists i: DeferredIndex do
            i < deferred_count & deferred[i].free = F_BLOCK & deferred[i].blk = b
          endexists)
  endforall;

invariant "a block is reused while an older lookup can read it"
  forall i: LookupIndex do
    (i < lookup_count & !isundefined(lookups[i].child))
    -> (blocks[lookups[i].child].state = B_LINKED
        | blocks[lookups[i].child].state = B_DEFERRED)
  endforall;

-- Data

invariant "a lookup reads a child that was not written"
  forall i: LookupIndex do
    (i < lookup_count & !isundefined(lookups[i].child))
    -> blocks[lookups[i].child].written
  endforall;

invariant "a lookup reads the rule-table entry of another rule"
  forall i: LookupIndex do
    (i < lookup_count & !isundefined(lookups[i].id))
    -> (!isundefined(rule_table[lookups[i].id].action)
        & rule_table[lookups[i].id].action = lookups[i].action)
  endforall;

invariant "a present rule is in no slot"
  forall id: RuleId do
    rule_state[id] = R_PRESENT
    -> exists s: Slot do
         !isundefined(slots[s].id) & slots[s].id = id
       endexists
  endforall;

-- Deadlock

liveness "every command completes"
  order_count = 0 & route.state = RE_IDLE & acl.state = AE_IDLE;

-- Cases the run must reach

cover "empty epoch: plain commit, then a freeing commit, during one lookup"
  exists i: LookupIndex do
    i < lookup_count & lookups[i].plain_seen & lookups[i].lag > 0
  endexists;

cover "later command of the other engine waits for its turn"
  order_count = 2
  & !empty(requests[order[1]])
  & empty(requests[order[0]]);

cover "move waits for its new copy at a busy bank"
  acl.state = AE_WRITE & acl.moving & acl.move_pending
  & !empty(bucket_bank_in[other(acl.slot)])
  & exists i: LookupIndex do
      i < lookup_count & !isundefined(lookups[i].id)
      & lookups[i].id = slots[acl.slot].id
    endexists;

cover "insert of a deleted rule id waits while a lookup still reads it"
  acl.state = AE_WAIT_ID
  & exists i: LookupIndex do
      i < lookup_count & !isundefined(lookups[i].id)
      & lookups[i].id = acl.id
    endexists;

cover "deleted rule id is inserted again"
  acl.state = AE_WRITE & !isundefined(rule_table[acl.id].action);

cover "allocation waits for pending frees"
  allocator.waiting & !can_take(allocator.reserve) & pending_blocks() > 0;

cover "allocation fails with TABLE_FULL"
  route.state = RE_TURN & order_count > 0 & root.linked;

cover "freeing commit waits for epoch E+1 to drain"
  order_count > 0 & !empty(requests[order[0]])
  & requests[order[0]].free != F_NONE & !epoch_can_advance();

cover "every epoch holds a lookup or a pending free"
  forall lag: Lag do
    lookups_at(lag) > 0
    | exists i: DeferredIndex do i < deferred_count & deferred[i].lag = lag endexists
  endforall;

cover "turn waits for completion queue space"
  order_count > 0 & !empty(requests[order[0]]) & completions = COMPLETION_DEPTH;
