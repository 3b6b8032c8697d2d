Ordering protocol models
========================

The commit, epoch and reclamation rules of :doc:`architecture` (sections "Commits, tokens and
epochs", "Allocators" and "Rule placement") were checked in two Murphi models before the route
engine, the allocators and the epoch unit were written in RTL. The protocol model holds the
messages between the update engines, the commit sequencer, the epoch unit with its deferred-free
queue, the allocator and the lookups. The pipeline model runs a short lookup pipeline cycle by
cycle, with its banks, the commit tokens, the staged commit words and the epoch counters. Both are
checked with rumur (Debian package rumur) and run outside CI.

Running the models
------------------

You run both models with ``make model``. The target generates each checker with rumur, compiles
it with ``cc -O2 -mcx16`` and runs it, and it fails if rumur or cc is missing, an invariant or
assertion fails, a message arrives that its receiver does not expect, a cover point is not
reached or the liveness property fails. Output goes to ``build/model/`` (set ``MODEL_DIR`` to move
it). ``make model-bugs`` copies each model into ``build/model/bugs/``, turns on one or two of its
``BUG_`` constants and fails unless the checker finds a counterexample. The constants in the
model sources stay false. The protocol model figures below come from the models of ``8524466``,
and the pipeline model figures from its version with the free stage.

.. list-table:: Run results (``make model`` on 8 threads, ``make model-bugs`` on one)
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - Protocol model
     - 5,434,832
     - 20,877,753
     - 2 to 3 minutes (about half of it the single-threaded liveness proof)
   * - Pipeline model
     - 1,057,785
     - 14,295,810
     - about 2.5 minutes on 2 to 4 cores
   * - All broken-rule runs
     - 235 to 610,216 each
     - up to 5,685,776 each
     - about 130 seconds in total

Protocol model
--------------

The route engine and the ACL engine run commands from one command queue. The route engine
rebuilds the child array behind one root entry (insert, delete that unlinks the array, delete
that shrinks it) and the ACL engine inserts and deletes rules by rule ID. The engines allocate,
write their banks, stage a commit word and request their turn from the sequencer. One step of
the sequencer is one cycle with no lookup at entry: it injects the token, files the frees under
the current epoch, advances the epoch and posts the completion. Lookups enter, take the root
entry and any matching bucket slot as of their entry, and leave in entry order after their last
read. Bank writes wait in their bank for any number of steps, which is how a busy bank appears.
Other messages are delivered in the step that sends them, because no ordering depends on their
delay. Each receiver checks each message against its own state, and a message it does not
expect is an error. Epochs are held as their distance from the current epoch, which is the 2-bit
epoch with its wrap.

.. list-table:: Protocol model size
   :header-rows: 1

   * - Item
     - Size
   * - Node blocks
     - 2, one of them reserved for route deletes
   * - Root entries
     - 1
   * - Rule IDs, actions
     - 2, permit and deny
   * - Bucket slots
     - 2, each in its own bank, any rule may use either
   * - Lookups in flight
     - 2
   * - Epochs
     - 4
   * - Deferred-free entries
     - 3
   * - Completion queue entries
     - 1
   * - Commands
     - unbounded, any mix, at most one per engine in progress

Pipeline model
--------------

The pipeline has eight stages: entry (credit check and epoch stamp), the root bank, two walk
stages without a table, the next-hop bank, two more walk stages, and the result-array bank, which
is the last read. The route
engine (insert, delete) owns the root and the result arrays, and the ECMP manager (next-hop write,
audit read) owns the next-hop table. The pipeline never stalls. A token enters only in a cycle
without an arriving lookup, and the bank writes the staged word when the token reaches its read
stage. The array write of the route engine lands in a free cycle of the result-array bank, which
a lookup at that stage or other maintenance can take. A scrubber reads the root word in free
cycles and writes it back unless a commit landed in between. There are no bypasses, so a
lookup reads RAM contents. The source of lookups leaves an idle entry cycle after every lookup.

The sequencer works as the RTL does. It decides each grant one cycle ahead from the state of the
current cycle, takes it in the next cycle without checking the epoch again, and holds a granted
commit until its token enters in an idle entry cycle. The route engine's free goes through a
one-entry stage that stamps it with the current epoch and passes it to the deferred-free queue
once there is room. The RTL's stage has two entries, so the model leaves out a second free waiting
behind the first. A grant is decided only while the stage is empty and no post is in flight, and
the completion is posted in the cycle after the turn ends.

.. list-table:: Pipeline model size
   :header-rows: 1

   * - Item
     - Size
   * - Stages
     - 8, root read at stage 1, next hop at 4, result array at 7
   * - Result-array blocks
     - 2, lowest free block first
   * - Deferred-free entries
     - 2
   * - Free stage entries
     - 1
   * - Completion queue entries
     - 1
   * - Longest run of lookups
     - 1 cycle

What they check
---------------

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - A free or newly allocated block is not linked for new lookups and is not held by a lookup
       that still has to read it. Each block is free, owned by the engine, linked or pending, and
       none is lost.
   * - Data
     - A lookup reads only child arrays that were written, and only the rule-table entry of the
       rule it matched. A rule that is present is in a bucket slot
       at every step of its moves.
   * - Order
     - A lookup does not see a commit while an earlier command of the queue is still uncommitted.
       In the pipeline model each read of a commit word must hold the commits issued before the
       lookup entered and none issued after, so the versions seen by in-order lookups do not go
       back.
   * - Epochs
     - In the pipeline model a lookup does not reach its last read under a closed epoch that
       nothing was filed under while a newer epoch holds a free. Every commit that advances the
       epoch files a free, because the model leaves out the reserve.
   * - Deadlock
     - From each reachable state, a state with all commands completed can be reached. In the pipeline
       model a ready turn waits at most 4 cycles and a waiting allocation at most 6 cycles.

The cover points must all be reached: an empty epoch (a commit that frees nothing, then a freeing
commit, during one lookup), a later command of the other engine waiting for its turn, a move
waiting for its new copy at a busy bank, an insert of a deleted rule ID waiting while a lookup
still reads it and then inserted again, an allocation waiting for pending frees, TABLE_FULL, a
commit held until epoch E+1 drains, a turn held by a full completion queue, and all four epochs
in use at once. The pipeline model adds both
engines with a token in flight, a lookup reading the old root with the token behind it, a child
write held by a busy bank, and a dropped scrub write-back.

What they found
---------------

Both models pass with the rules as the architecture states them, with the decisions below.

The fix for an empty epoch has two parts, and only the release rule carries safety. With release
by the counter of E alone, two freeing commits of two engines with no lookup between them (an ACL
delete, then a route delete) also leave an empty epoch, and the route array is released under a
lookup. With all commits advancing the epoch but the release rule intact, nothing unsafe happens,
but a plain commit then waits for epoch E+1 to drain and its turn exceeds the 3-cycle bound. The
tests cover both cases (``empty_epoch_waits_for_older`` and ``release_after_every_older_epoch`` in
``unit/alloc/test_epoch_unit.py``, and the plain commit that goes through while the epoch cannot
advance in ``test_epoch_and_free_hold`` of ``unit/ctrl/test_ctrl_sequencer.py``).

Once the grant was decided a cycle ahead and the frees went through a stage, a turn with a free
starts at least 5 cycles after the previous token. The five-stage pipeline then no longer reached
two cover points (an empty epoch during one lookup, and both engines with a token before their
banks), and with seven stages the empty-epoch release gave no counterexample, because the lookup
had read its block before the release. The pipeline was lengthened to eight stages with the
next-hop bank at stage 4. To keep the run under five minutes the longest run of lookups was cut
from three to one. The model also
checks that a request is never withdrawn between the decision and the grant, and that the epoch
never advances while a free is in the stage.

With turns of at least 4 cycles, at most two tokens enter during one lookup, so the four epochs
never run out and no commit waits for epoch E+1. A plain commit that advances the epoch is then
never held, and the turn bound no longer catches it. The pipeline model therefore checks the empty
epoch itself when a lookup reaches its last read. The check is not an invariant, because with the
release rule also broken it would hide the block released under the lookup.

A first draft that filed frees under the epoch its own token opens failed the liveness check.
The free stays pending until the next freeing commit, and a route command that waits for that
block cannot let one through.

With a deferred-free queue of 2 entries, a full queue always held a freeing commit before epoch
E+1 could, so the E+1 rule was not exercised. It is reached with 3 entries. The eight-stage pipeline
model does not reach it at all, because one route command takes longer than the pipeline.

Rules the specification must state
----------------------------------

Each of these had to be decided to write the models, and the specification must state it:

#. Frees go with the commit request and are filed under the epoch that is current before the
   token advances it. The new epoch applies to lookups that enter from the next cycle. A free
   that waits in a stage is stamped as it enters, and the commit is granted only once the stage
   is empty.
#. The epochs older than E are those from the current epoch plus 1 (mod 4) up to E minus 1.
   Frees filed under E go back when E is not current and no lookup is counted under any epoch
   from the current epoch plus 1 up to E.
#. One deferred free is released per cycle, oldest first. A newer epoch cannot become releasable
   before an older one, so the queue needs no search.
#. A free counts as pending for its allocator from filing until the allocator has marked the
   block free, so no allocation completes with TABLE_FULL while a block is on its way back.
#. An allocation completes with TABLE_FULL only if no block is free for it (an insert may not
   take the reserve) and none is pending. Otherwise it waits.
#. A command that commits nothing (NOT_FOUND, EXISTS, TABLE_FULL, an audit read) takes its turn
   without a token and without an idle entry cycle. It needs only completion queue space.
#. An insert naming a present rule ID completes with EXISTS. An insert naming a rule ID in
   deferred free waits for it. A delete naming a rule ID in deferred free completes with
   NOT_FOUND.
#. A bank acknowledges a write when it has written the word, not when it accepts the request.
#. In a move, the write that removes the old copy may be the commit itself (the inserted rule
   written over the displaced one). It is requested only after the new copy is acknowledged.
#. The bank writes the staged word in the cycle in which the token is at its read stage.
   No other maintenance uses that cycle, and no commit word is written earlier.
#. Each bank has one staging register. This is enough because each table has one owning engine
   and an engine starts its next command only after its commit is written.
#. A scrub write-back is dropped if a commit wrote the word after the scrub read it.
#. A lookup is counted from its entry cycle through the cycle of its last table read. A block
   released in one cycle can be granted in the next.
#. Commands progress only while lookups leave idle entry cycles. Once epoch E+1 has drained, a
   ready turn waits at most the longest run of back-to-back lookups plus 3 cycles (the decision,
   the grant and the token request), and an allocation waiting for a pending free gets its block
   within the number of cycles from the commit's bank stage to the last table read (4 and 6 in
   the pipeline model).

Broken rules and their counterexamples
--------------------------------------

Each line is the shortest counterexample (one checker thread) that ``make model-bugs`` finds,
with the tests that cover the case.

.. list-table::
   :header-rows: 1

   * - Broken rule (constant)
     - Model
     - Counterexample
     - Test
   * - Only commits that free something advance the epoch, and release waits for every older
       epoch (``BUG_EMPTY_EPOCH_ADVANCES`` with ``BUG_RELEASE_ONE_EPOCH``)
     - pipeline
     - A next-hop write and a route insert that replaces array 0 are queued. A lookup enters in
       cycle 2, and the next-hop token enters in cycle 3 and advances to E+1. In cycle 4 the
       lookup takes array 0 from the root and the free of array 0 enters the stage under E+1.
       The insert token enters in cycle 8 and advances to E+2. In cycle 9, E+1 counts no lookup,
       so array 0 is released while the lookup has yet to read it.
     - ``unit/alloc/test_epoch_unit.py`` (``empty_epoch_waits_for_older``),
       ``top/test_top_routes.py`` (a next-hop write, then a delete with lookups of the route in
       flight and an insert that reuses its block)
   * - Release waits for every older epoch (``BUG_RELEASE_ONE_EPOCH``, alone or with the
       constant above)
     - protocol
     - An ACL delete of rule 0 and a route delete are queued. A lookup enters holding array 0,
       the ACL delete commits (E to E+1), then the route delete commits with no lookup between,
       files array 0 under E+1 and advances to E+2. Array 0 is released at once under the lookup.
     - ``unit/alloc/test_epoch_unit.py`` (``release_after_every_older_epoch``), ``make formal``
       (reclamation safety)
   * - Only commits that free something advance the epoch (``BUG_EMPTY_EPOCH_ADVANCES``)
     - pipeline
     - A next-hop write and a route insert that replaces array 0 are queued. A lookup enters in
       cycle 1, and the next-hop token enters in cycle 3 and advances to E+1 with nothing filed
       under E. The free of array 0 is filed under E+1 in cycle 5. In cycle 9 the lookup reaches
       its last read under E, which holds no free, while array 0 waits behind it.
     - ``unit/ctrl/test_ctrl_sequencer.py`` (``test_epoch_and_free_hold``, a plain commit while the
       epoch cannot advance)
   * - A commit is requested after every write is acknowledged (``BUG_COMMIT_BEFORE_ACK``)
     - protocol
     - A shrinking route delete gets block 1, its write waits in the node bank, and the commit is
       granted. A lookup entering next takes the new root entry, which links the unwritten
       block.
     - ``unit/route/test_route_engine.py`` (``test_busy_banks``)
   * - Same rule
     - pipeline
     - A route insert writes block 1 while other maintenance keeps the result-array bank busy.
       The token enters in cycle 6 and a lookup in cycle 7. The lookup reads the new root at
       stage 1 in cycle 9 and the still unwritten block 1 at stage 7 in cycle 15.
     - ``unit/route/test_route_engine.py`` (``test_busy_banks``)
   * - The old copy is removed after the new copy is acknowledged (``BUG_REMOVE_BEFORE_ACK``)
     - protocol
     - An insert of rule 1 into slot 0 displaces rule 0 to slot 1. The copy waits at bucket
       bank 1, the rule-table entry is written and the commit overwrites slot 0, so rule 0 is in
       no slot.
     - ``unit/acl_engine/test_acl_engine.py`` (``acl_two_move_chain``), ``make formal``
       (make-before-break visibility)
   * - Commits are granted in command queue order (``BUG_COMMITS_OUT_OF_ORDER``)
     - protocol
     - A route insert (still allocating) is queued before an ACL delete. The ACL delete commits
       first, and a lookup entering then sees the rule deleted and the route unchanged.
     - ``unit/ctrl/test_ctrl_sequencer.py`` (``test_later_engine_waits``, ``test_random_order``)
   * - Same rule
     - pipeline
     - A route insert (still allocating) is queued before a next-hop write. The next-hop token
       enters first, and a lookup entering in the next cycle sees the next-hop write without the
       route insert.
     - ``unit/ctrl/test_ctrl_sequencer.py`` (``test_later_engine_waits``),
       ``top/test_top_routes.py`` (cross-engine pairs)
   * - A deleted rule ID passes through deferred free (``BUG_RULE_ID_IMMEDIATE``)
     - protocol
     - A lookup matches rule 0 (permit). Rule 0 is deleted and its ID is free at once, an insert
       of rule 0 with deny writes the rule table, and the lookup reads deny.
     - ``unit/acl_engine/test_acl_engine.py`` (``acl_delete_reinsert``), ``top/test_top_acl.py``
       (delete and re-insert of one rule ID under matching traffic)
   * - The staged word is written when the token reaches the bank (``BUG_WRITE_AT_INJECTION``)
     - pipeline
     - A lookup enters one cycle before a route delete token. The root is written when the token
       enters, so the lookup reads the deleted root at stage 1.
     - ``unit/bank/test_table_bank.py`` (``test_commit_timing``), ``unit/walk/test_walk.py``
       (``test_commit_under_traffic``)
   * - A scrub write-back is dropped after a commit (``BUG_SCRUB_OVER_COMMIT``)
     - pipeline
     - The scrubber reads the root the cycle before a route delete token reaches it. The token
       unlinks array 0, array 0 is released, and the write-back links the freed array again.
     - ``unit/bank/test_table_bank.py`` (``test_scrub``, a commit between the scrub read and its
       write-back)

What the models leave out
-------------------------

The protocol model leaves out the ECMP manager (its commits behave like an ACL insert or a route
delete), the host table and its cuckoo moves, the overflow array, range-table swaps, fences,
audit writes, ECC errors, reset, more than one allocator, buddy block sizes, chains of more than
one move, and TABLE_FULL from the ACL engine. Lookups take their commit words at entry, which the
pipeline model justifies, and the travel time of a token is not modeled.

The pipeline model leaves out the ACL engine and rule IDs, two-cycle table steps, the other walk
stages, the host table and ACL paths, the reserve and TABLE_FULL, fences, ECC errors and reset.
Its source of lookups leaves an idle entry cycle after every lookup, which real traffic does not
guarantee, and runs of two or more lookups are not checked. The free stage holds one
entry where the RTL holds two, because each route command of the model frees one block, and the
frees of the ECMP manager are not modeled. The hold of a commit until epoch E+1 drains is checked only in the protocol
model.
