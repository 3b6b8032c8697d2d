Antipolo-LPM verification
=========================

The block is checked in simulation with cocotb 2.1 and pyuvm on Verilator, against one
transaction-level reference model written from :doc:`interface` and :doc:`architecture`. Every test
runs on fixed seeds, starts from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``), has the bound checker modules of ``dv/sva`` compiled in with
``--assert``, and stops on a cycle watchdog rather than hanging. Expected values come from the
reference model or from an independent Python implementation, never from the design. You run the
whole suite with ``make test`` and everything that CI runs with ``make ci``.

``make ci`` runs lint, elaboration and the proofs in parallel, then ``make test``, then ``make
coverage`` and ``make coverage-check``, then ``make mutants``, and
prints the wall and CPU time of each phase. Tests that build the same toplevel with the same build,
sources and parameters share one Verilator model under ``build/sim/models``, built once under a
lock, and ccache keeps the compiled C++ when it is installed. The evaluation code is compiled at
``-O1`` and the run-once code at ``-O0``. The models pass
``--param=sccvn-max-alias-queries-per-access=100`` to gcc, because its value numbering otherwise
spends much of the ``-O1`` compile of a large flat model walking aliases. In ``make test`` on
``4b35fec`` this cut the build of the small and 1/16-scale top-level models from 725 and 1,194 to
583 and 1,021 seconds of CPU time, and the lookup test on the small model took the same CPU time
with and without it. Every model build and every run
adds its wall and CPU time to ``build/sim/times.tsv``, and ``make test`` ends by printing the
costliest of them and the CPU time of all builds and all runs. ``make test`` starts the top-level
tests and the tests on the larger builds first, so that on two cores no long run is left to the
end. The capacity run is left out of ``make test`` because it takes about 22 minutes alone with its model build, and you run
it with ``make capacity``. The full-size capacity run on the default build takes 3 to 3.6 hours on
one core, and you run it with ``make capacity-full``. The top-level tests on the 1/16-scale build are part of ``make test``,
and ``make test-scale16`` runs them alone. Their model took 1,021 seconds of CPU time to build in
``make test`` on ``4b35fec`` (above). The route, ACL placement and lookup tests took about 4
minutes to run, as ``build/sim/times.tsv`` recorded them in ``make test`` on four cores of a loaded
8-core machine, and the mixed command rate test about 75 seconds more, because it shares their
model.

The models are built without ``--public-flat-rw``, because making every signal public multiplies
the C++ of the larger builds. A test sees the signals of its toplevel module and its generate
blocks, the RAM arrays that the backdoor loaders write, and the few internal signals named in
``dv/verilator.vlt``. If you add a test that samples another internal signal, name it there, or
the test stops with an ``AttributeError`` on that handle. The primitive tests under
``dv/tests/unit/common`` build their small models with the stock runner and see every signal.

Reference model and environment
-------------------------------

``dv/model/apl_model.py`` keeps a route dictionary per VRF and family searched by descending prefix
length, the next-hop table, the ECMP groups as resilient bucket maps with the reassignment rule of
the specification, a linear priority scan of ACL rules, the miss and default ACL actions, and the
outcome precedence. It records a version at every completed command. ``dv/model/host_table.py``
places /128 routes in the two ways and the stash by the rule placement procedure and the host
hashes, so the tests predict TABLE_FULL and every stored bucket and stash word that an audit reads.
``dv/model/anchor_table.py`` does the same for the anchor entries of the /64s that hold long
prefixes, over the anchor hashes, and gives the words that audits of the anchor ways and stash
read. The model finds long prefixes by the same longest-match search as every other route. It uses
the number of long prefixes under a /64 only to tell which anchor, extension and result words a
lookup reads, so that an uncorrectable word traps exactly the lookups that read it.
The model shares nothing with the trie: ``dv/model/trie_image.py`` builds table images only as
stimulus for the lookup tests that load tables by backdoor.

The ACL part is kept in ``dv/model/acl_model.py``. A lookup takes the matching slot with the lowest
priority and then the lowest rule ID among the buckets its key hashes to and the overflow array,
and reads the action from the rule table, so a rule lost to an audit write drops out of the scan
while its ID stays present. The model decides every ACL status itself, TABLE_FULL and
GROUP_NOT_EMPTY included. Where a status depends on placement, ``dv/model/acl_placement.py``
places the rule by the rule placement procedure and the hashes of the specification, which also
gives the rule table locations and bucket words that audit reads are compared with.

``dv/env`` holds the pyuvm components: the request driver on ``s_axis_req`` (random gaps at a set
offered load, 83% by default, and bursts), the result consumer on ``m_axis_res`` with random
backpressure, the AXI4 and AXI4-Lite agents, a monitor and the scoreboard. The scoreboard checks
that every result equals the model at some version between the last completion before its request
and the first completion after its result, that in-order results never go back in version, that no
lookup is lost or duplicated, that ``s_axis_req_tready`` follows the ready rule of the
specification once init is done, and that the latency equals the build's (44 cycles, or 41 with
extension depth 0) whenever the output is idle.
The monitor samples the lookup ports, ``irq`` and the reset in every cycle. A test that times a
register write against lookups also has it record the AXI4-Lite AW and W transfers.

The ready rule is checked against A(t) - L(t), counted from the monitor's handshakes, so that a
result leaving in cycle t returns its credit in cycle t. With the output held ready since init, A(t)
- L(t) must stay at the latency or less. The scoreboard also counts every cycle after init in which
``s_axis_req_tready`` is low while ``m_axis_res_tready`` is high. Each such cycle is an error that
fails the test, and the count is the figure of the first target. It is taken in the testbench alone,
independent of the bound checker that asserts the same rule inside the design. The random traffic
phases of ``test_top_lookup.py`` and the route, rule, /128 and mixed churn tests print it for each
run and fail when it is not 0. The same churn tests and the route and rule rate tests also count the
cycles of their run in which ``s_axis_req_tvalid`` is high, and fail when a request was offered in
fewer than 297.6 / 360 of them (82.67%), the worst-case lookup rate at 360 MHz. The request driver
draws random bursts and gaps for its 83% load but cuts a run short where its busy cycles would fall
below 83% of all cycles so far or run more than one mean burst (8 cycles) ahead, so every window of
5,000 cycles or more offers at least 82.8% while the sequence has requests. Because ``rst_n`` gates
every valid and ready output, the cycle in which ``rst_n`` falls is left out of the count, and a
result waiting on the output may drop in that cycle.

The command runner dates each completion by the first ``CPL_NEXT_SEQ`` read that shows it. It
reads that register back to back while a command is open, so a completion is dated within one
register read of its count and not behind the record reads of the commands before it. A read that
does not yet show a command also bounds every command behind it, because none of them may become
visible before that command is counted. The scoreboard takes the lower end of a result's window
when it compares the result, so a completion dated after the lookup was accepted still binds it.

A route insert that a test submits without a strict status may end in TABLE_FULL only where the
testbench can show that an allocator could be full. Before the push, the runner counts the trie
arrays of the current version with every open insert added, by the trie layout of the
specification (``dv/tests/top/trie_shape.py``). An allocator can refuse a block of class c only if
every aligned block of class c holds part of an array in all but one region of the largest class,
because the buddy rule merges any free aligned block into one free block at least that large.
Where no allocator on the insert's path can reach that, a TABLE_FULL fails the test. Otherwise the
runner holds the commands behind the insert until its completion has been read, so that no later
command can free a block first, and after a TABLE_FULL it reads the free counts of every allocator
the insert needs. At least one of them must have no free block of the needed class or larger,
apart from one block of the largest class (the reserve). While a test has stopped the completion
reads, the queue cannot be held, and a TABLE_FULL fails. Each run logs how many inserts had
TABLE_FULL ruled out, how many held the queue and how many refusals the free counts showed.

With a word broken, the host table runner expects ECC_ERROR for a route command of the trie exactly
when a word it reads is broken. These are the words of its path, from the root word (or the short
word of a /0 to /7) down the nodes that exist to the prefix's node, and the words of every array
it copies. An insert copies the result array of the prefix's node, or the child array that takes
its first new node. A delete copies what stays of that result array and of every child array that
loses a node the delete empties. A replace and a failed command copy nothing. A /128 command reads
its two home buckets and, for an insert, every bucket of the placement search, which the host table
model lists.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``unit/common/test_secded.py``
     - every single-bit position corrected and every double-bit pair flagged, widths 8 to 128
   * - ``unit/common/test_ram_wrappers.py``
     - flop and macro-tiled RAM wrappers against a Python dictionary and the ``mem`` backdoor
   * - ``unit/common/test_fifo_skid.py``, ``test_popcount_prio.py``
     - FIFO, skid buffer and RAM queue under random valid and ready, popcount and priority
       encoder. The RAM queue runs with and without its write register, with the head valid
       checked in every cycle against a model (head in the second or third cycle after a push
       into the empty queue), a full queue with a push and a pop in each cycle, and a one-cycle
       reset with a push at its edge
   * - ``unit/common/test_crc.py``
     - the parallel CRC-32 and CRC-32C against a bitwise model, check values and random words
   * - ``unit/bank/test_table_bank.py``
     - init sweep, port arbitration at 83% lookup load with the slot reserved a cycle ahead and
       10% of cycles reserved without a read, commit timing, ECC at every bit, scrub and its
       write-back rule, error injection and its races with writes, stages and staged words,
       requests held 20 cycles past done that must invert the word once, writes and stages offered
       in each cycle of such a hold, each in six bank shapes of one slice, one of them built with
       ``EARLY_SLOT`` and one with ``MAINT_REGISTER``, whose model holds two requests and grants the
       oldest in the first free cycle after its port handshake
   * - ``unit/bank/test_table_bank_slices.py``
     - a 2,680-bit word in four slices: slice writes, reads of each slice, stages into the staged
       word and commits, requests held while a word is staged, reset between a slice write's read
       and its RAM write, single errors in other slices corrected and double errors kept by a
       slice write, injection at all 24 lanes, slice writes to the injected word offered in each
       cycle of a held request and granted only after it falls, scrub around slice writes and
       staged words, and slice traffic with injections and scrubbing under lookups on 83% of
       cycles
   * - ``unit/bank/test_inject_tree.py``
     - injection fan-out by table id through two registered levels, owned and the unowned answer
       5 cycles after the request, back-to-back requests one cycle apart, and a request held 20
       cycles past done in each bank that must invert its word once
   * - ``unit/front/test_front_*.py``
     - credits under random backpressure, range matcher against a Python model including
       unsorted and invalid boundaries and a swap under traffic, ``range_swapped`` high in exactly
       the cycles a table 40 or 41 token is in the intake register and low for tokens of other
       tables, token slots and epoch counters, reset and init
   * - ``unit/walk/test_trie_image.py``
     - the table image builder of the lookup tests against a longest-prefix search, and the
       Python SECDED model
   * - ``unit/walk/test_walk_stage.py``
     - one walk stage against a Python model of the table step, five stage and build variants
   * - ``unit/walk/test_walk.py``
     - root stage, 14 stages and real banks against a longest-prefix search, the result exactly
       at the result read (cycle 33, three cycles after stage 14) for both families, ECC stops,
       commits under traffic with ``commit_done`` in the cycle after the write, maintenance round
       trips answered 2 cycles after the handshake (3 at the buffered root and short banks), reset
   * - ``unit/ext/test_anchor_table.py``
     - the anchor probe with its two way banks and stash against an anchor reference, entries
       written through the maintenance ports: a hit in every slot of both ways and in every stash
       entry and misses for near keys, IPv4 and bad VRFs, inline prefixes of length 65, 96 and 127
       covering exactly the addresses that share their bits, a trie entry's first node stepped for
       every nibble into extension bank 2, a double-bit error in either home bucket trapping the
       lookup and a single-bit error corrected, staged words and stash entries seen by exactly the
       lookups behind their token, and reset in mid-traffic
   * - ``unit/ext/test_ext_stage.py``
     - one extension stage with its bank against a model of the table step, for stages 2, 9 and 16
       on the small build: node steps on the stage's nibble, token commits, double-bit errors and
       a reset in mid-traffic, with no children at stage 16
   * - ``unit/ext/test_extension.py``
     - the anchor probe and all 15 extension stages together against a longest match over each
       /64's prefixes, inline and trie /64s answered at the result read (cycle 33), and extension
       nodes broken by injection one at a time, trapping the lookups that read them until each is
       written back
   * - ``unit/result/test_result_stage.py``
     - every outcome of the precedence, ECMP buckets of 64 and 256, groups of 1, 3, 64 and 256
       members with flow hashes that differ only in ignored bits, ECC in each table, commits of
       each table, backpressure and reset
   * - ``unit/ctrl/test_ctrl_*.py``
     - command and completion windows, queue full, dispatch checks, absent engines, commit order
       across engines, holds on a full completion queue and on the epoch, full order and
       dispatcher queues behind a held commit, fence, registers, interrupts, error log, an access
       in the first cycle after reset. The dispatch checks include the depths, lanes and owner of
       tables 44 to 61, and the register test reads the free counts of allocators 17 to 31 and
       starts injections into allocators 17 and 31 (``test_injection``). ``test_absent_engines``
       runs in its own build with ``ENGINES_PRESENT`` 4'b0011. ``test_grant_timing`` checks the
       exact cycles of the grant, the token, the post and the count, with and without a free in
       the cycle before the request, and the 2-cycle gap from a post to the next grant.
       ``test_free_stage_holds_grant`` fills the free stage with the deferred-free queue not ready
       and requires no grant or token for 50 cycles and HOLD set. ``test_error_log_pop_race``
       applies ``ERRLOG_POP`` before, in and after the cycle the log takes a burst, on a full log
       and on a one-entry log that sees its entry again. ``test_dispatch_behind_held_engine``
       queues a next-hop and a rule command behind a route command whose engine is not ready. It
       checks ``CMD_SPACE`` and the queue's count after each push and while held, the count in
       every cycle after the release, and the bytes that each engine gets, and it requires a command
       pushed into an empty queue to be accepted 4 cycles after its pushing beat. The engine
       stand-ins sample the descriptor at the output of the dispatcher's skid buffer. The bound
       ``apl_dispatcher_chk`` asserts that the skid buffer takes commands and the dispatcher hands
       them on in sequence order, that the dispatcher is busy while the buffer holds a command,
       and that the command count equals the RAM queue's entries, the buffer's and a dispatch of
       the cycle before
   * - ``unit/alloc/test_*.py``
     - buddy split and merge, reserve, Pending and Full, bounded latency, uncorrectable bitmap
       words, epoch unit release rule with an empty epoch, full deferred-free queue (in the epoch
       unit bench by a held allocator, and in the allocator set bench behind a held rule ID release,
       with every rule ID released in filing order), an allocation that meets the release of the
       only block that can serve it at every offset (Pending or Ok, never Full). The allocator set
       bench covers the extension bank allocators 17 to 31 beside the others on the small and
       default builds: the reset counts of all 31 block allocators, a block of each filed and
       released through the epochs with the extension banks' pending flags, and a double-bit
       error injected into allocator 31 and logged by it alone (``extension_injection``). The
       allocator bench times each port at an idle allocator, serves four held requests in
       round-robin order, checks that every ready falls in the cycle in which rst_n falls, and starts
       injections around the handshake of an allocation and of a refusal, each of which must be done
       exactly once. The allocator set bench checks that releases for different idle allocators
       leave the deferred-free queue in consecutive cycles (``release_drain_rate``)
   * - ``unit/acl/test_acl_lookup.py``
     - the ACL lookup path against a linear priority scan of the rules, every group and both
       tables, overflow entries, priority ties, equal priorities across groups and the overflow
       array, wildcard and exact rules, a winner removed between back-to-back lookups,
       rule-table actions, token commits under traffic at each ACL table, double-bit errors in a
       bucket word and a rule entry, single-bit correction, audit reads of the wide word, scrub,
       reset in mid-traffic, and no ready on the slot port for a bank index past the overflow
       array (``acl_slot_bank_range``)
   * - ``unit/route/test_route_engine.py``
     - the route engine's own testbench: banks, allocators and sequencer modelled in Python with
       random free slots (the result table with its maintenance request buffer), an independent
       walk of the table image after every command, one commit per command, block ownership,
       TABLE_FULL changing nothing, free counts back at reset values, busy banks at commit time,
       audits, and the rate per command. Two deletes at a full node bank each take the reserve
       and restore it: two commits at one word, the rewrite only after the lookups ahead of the
       first token have left, the old block's unused half given back, and the reserve whole before
       the next command. Long prefixes run against Python
       models of the anchor ways, the anchor stash and the extension banks, with the anchor
       placement from ``dv/model/host_table.py`` over the anchor hashes: a /127 inline, /65, /96
       and /127 under one /64 in every insert order, 40 prefixes under one /64 from inline form to
       a trie and back to inline form, every anchor visible on every write of a cuckoo move,
       TABLE_FULL with no anchor place and with a full extension bank (nothing changed, free
       counts unchanged), a delete at a full extension bank restoring the reserve with two anchor
       commits, ECC_ERROR for a lost anchor bucket, a path node and a node of the remaining
       prefix's chain, audits of tables 44 to 61 with every anchor entry invalid after an audit
       write or repair, a route command offered right behind an anchor audit and taken two
       cycles after the audit ends, reset in mid-insert, and the long-prefix change rate. A run
       of a build with an extension depth of 0 checks UNSUPPORTED_LENGTH
   * - ``unit/host/test_host_table.py``
     - the host table lookup unit against an independent Python model of the hashes, the way
       compare and the stash: hits in both ways and the stash, misses for IPv4, bad VRFs and
       near keys, a result in exactly cycle 33, staged commits of each way and the stash visible
       to exactly the lookups behind their token, a double-bit error trapping the lookups that
       read the bucket and logged with it, scrub of a single-bit error, audit reads of every word,
       reset in mid-traffic and a request in the first cycle after init
   * - ``unit/host_update/test_host_update.py``
     - the host table's update unit with both way banks, the stash and the commit tokens modelled
       in Python (random port backpressure, responses after the read latency, one staging register
       per bank), every stored word compared with ``dv/model/host_table.py`` after each command:
       an insert into the empty table, an insert with a free slot in way 1 only, EXISTS and
       NOT_FOUND, replace and delete in both ways and the stash, a random fill whose chains reach
       8 moves and fail at their bound and by a repeated slot, stash fallback, a full stash giving
       TABLE_FULL with no word changed, every moved route visible after every write, audit reads
       of every lane of a way word and a stash entry, audit write with and without ZERO_LANES,
       repair (NOT_REPAIRED, then a commit over a lost lane), ECC_ERROR for route commands and
       audit writes that meet a lost bucket, a bucket lost after one and after two moves of a chain
       (ECC_ERROR, every route then held in exactly one slot), done as a single pulse in the
       cycle after the completion handshake or the commit token with no request beside it,
       commands started in the cycle after done with tokens on time and one cycle after the write,
       reset in mid-insert, and one-cycle resets as the token lands and as the stage answer
       arrives, each followed by a command in the first cycle after reset
   * - ``unit/host_update/test_anchor_update.py``
     - the same unit in its anchor table instance, driven a step at a time: lookup, place,
       two rewrites in one hold with the bucket's other entries kept, clear, release, ECC_ERROR at
       the lookup of a lost bucket, a random fill with chains of several moves, every anchor
       visible after every write, the stash, TABLE_FULL with no word changed, and audit writes and
       repairs that leave every entry of the word invalid
   * - ``unit/ecmp/test_ecmp_*.py``
     - next-hop writes, group and member commands against the model's bucket maps, pool full,
       reserve (the reserve block filed with the second commit and back before the next command),
       audits, reset, member lists at their limits (a different member in every bucket, one member
       in every bucket, one or two other members taking a level per pick, the last member), adds
       whose donors give buckets out of bucket order, an uncorrectable bucket word in the middle of
       the count, reset during the sort and the pick walk, and every command's cycles against the
       bounds of the interface specification. The bound test and the random mix model the banks
       with the maintenance request buffer that the result stage builds them with, and the other
       tests without it
   * - ``unit/cuckoo/test_cuckoo_plan.py``
     - the shared cuckoo planner against a Python model of the placement procedure with random
       read stalls and latency: free slots in h0 and h1, chains of 1 to 8 moves, a repeated victim
       slot, the bound, the search from h1 after h0, uncorrectable buckets, and 300 random tables
   * - ``unit/acl_engine/test_acl_engine.py``
     - the ACL engine's own testbench: real table banks for the rule and bucket tables and a flop
       model of the overflow array, all behind the lookup's slot port decode (``apl_acl_slot_port``)
       with the lookup's answer chain (one merge and one register per group), lookups on a
       random 83% of every bank's cycles, and the commit sequencer, deferred free and the front
       end's range table copy in Python. A swapped range table is copied, with ``range_swapped``
       raised, 2 to 30 cycles after its commit is granted. Every status, placement in h0 and h1, a
       two-move chain with the new copy's bank held busy, chains that fail at their bound, overflow
       and TABLE_FULL changing nothing, delete and re-insert of one rule ID, audit write of a broken
       bucket followed by reuse of its slot and the delete of the lost rule, patterns, range swaps
       of both fields each with an audit read of the new entry queued right behind it, use counts
       back at zero, and the rule change rate. A pattern write with an insert into its group queued
       right behind it, and a range write with its swap and an audit read queued right behind it,
       must see the write. Fifty-six inserts into one group run with every bank busy on 97% of its
       cycles, so the planner's reads wait in the sequencer's slot buffer, and a reset while that
       buffer is full is followed by a command presented through the reset and an insert into the
       cleared tables. Inserts whose chain meets an uncorrectable word are
       run with the error before any move, after one move, after two moves (at the read that also
       gives the staged word), in a chain that passes one bucket twice, and in a moved rule's rule
       table entry. The reference
       applies the moves written and empties the slot that the last one left, and the last moved
       rule is then deleted from its one slot. An insert whose first move's write is answered as
       uncorrectable, because another slot of the free end's word is broken after the mover has read
       it, must leave every rule where it was. After every command the bank contents and rule table
       locations must equal the placement reference, and a checker fails the test in any cycle in
       which a committed rule is in no slot. The bound checker ``apl_acl_move_chk`` fails any insert
       that ends with a moved rule still held in the slot it left. An insert with a chain of eight
       moves runs with the rule table held busy, so that every relocation waits in the update queue.
       The bound checker ``apl_acl_slot_chk`` fails a slot request past the overflow array and a
       grant while a write is open, and ``apl_acl_answer_chk`` fails two answers in one cycle and
       answer fields without an answer. ``apl_acl_engine_chk`` fails a range swap that arrives while
       the engine awaits no range commit, and a shadow range write that lands while a swap is
       requested or awaited

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``top/test_apl_model.py``
     - the reference model against hand-worked cases of the specification
   * - ``top/test_top_lookup.py``
     - lookups of both families at every prefix depth, outcomes and ECMP, ECC traps from
       backdoor corruption, random traffic at 83% load with backpressure, the miss and default
       ACL registers, NOP, FENCE and unknown commands, reset in mid-traffic. The random traffic
       runs four phases (83% load with the output ready on 70% of cycles, 83% load and back to back
       with the output held ready, and 83% load with it ready on 25% of cycles), and every phase
       must show no cycle of ``s_axis_req_tready`` low while ``m_axis_res_tready`` is high.
       Backpressure must take all 64 credits at least once
   * - ``top/test_top_backpressure.py``
     - request tready in the cycles in which the output resumes, on the small and 1/16-scale
       builds. A request is offered in every cycle while ``m_axis_res_tready`` is held low until
       intake stops with all 64 credits taken, and for 60 cycles more. The test then drives
       ``m_axis_res_tready`` itself with 200 one-cycle pulses and 200 two-cycle pulses, each
       followed by 1 to 6 cycles low, and then 2,000 cycles ready at random on half of them. The
       pattern is fixed before it is driven, so neither port depends on ``s_axis_req_tready`` in
       the same cycle. In every cycle with the output ready, ``s_axis_req_tready`` must be high and
       a request must be taken, and a request must have been offered in every cycle of the
       pulses. After the output is handed back held ready, 32 lookups of both families are sent one
       at a time, and each must show its first valid result at the build's latency (44 cycles)
       after its request. Every
       result is checked by the scoreboard for order, loss and the model's answer. On the small
       build alone, ``ResetLeavingTest`` takes a one-cycle and a three-cycle reset in a cycle in
       which a result leaves with all 64 credits taken, once with ``m_axis_res_tready`` held high
       through the reset. After init, exactly 64 requests must be taken with the output held low,
       request tready must then stay low for 200 cycles, and those 64 results must leave first
   * - ``top/test_acl_model.py``
     - the ACL part of the model and the placement procedure against hand-worked cases, the two
       laid-out chains of 8 moves (from the second home, and from the first home after a delete) on
       the small and 1/16-scale geometry, and the generated rule set on the 1/16-scale geometry
   * - ``top/test_top_acl.py``
     - rules of every action against routes, ECMP groups, bad VRFs and an uncorrectable rule
       table entry, every ACL status, port ranges and swaps under traffic, the default action
       register, delete and re-insert of one rule ID with another action under matching traffic,
       a two-move cuckoo chain at 97% load with lookups on the moved rules, a chain that fails at
       its bound with placements and free counts read back unchanged, a double-bit error injected
       in a bucket (trap results, error log) cleared by audit write with the slot re-used before
       the lost rules are deleted, 1,200 random rule commands (over a thousand inserts and
       deletes that succeed) with route changes at 83% load and output backpressure, the rule
       change rate, free counts after every rule is
       deleted, and the generated 512-rule set (``dv/tests/cases/acl_rule_set.py``) placed at the
       1/16-scale build. In the mover error case an insert needs two moves, and the source bucket
       of the second move is broken by backdoor in the cycle the first move's write lands. The
       insert must give ECC_ERROR, the new rule must never match, the other rules must keep
       matching, and after an audit write clears the bucket and every rule is deleted, lookups
       aimed at the moved rules must find no match. In the free-end case an insert needs a chain
       of 0, 1 or 6 moves, and two data bits of the free end's slot are inverted by backdoor in the
       cycle the cuckoo plan reports ``plan_found``, while no bucket of the chain has been written.
       The insert must give ECC_ERROR, no bucket of the chain may change until the completion, the
       error log must hold the bucket with source maintenance, the rule table entries of the chain
       must read back unchanged, and lookups aimed at the chain's rules must trap only where they
       read the broken bucket. An audit repair of the lane then lets the same insert succeed. A
       separate run does the same for a chain of 8 moves, the specification's bound. Random rule
       sets of the small build's one eligible group do not reach it, so the 16 rules before the
       insert are laid out by hand in ``dv/tests/cases/cuckoo_chain.py``. The chain from the new
       rule's first home repeats a slot after four victims, and the chain from its second home
       finds a free slot after exactly eight moves. A third run
       (``test_top_acl_free_end_first_home_small``) takes a chain of 8 moves from the first home.
       Its last victim sits in table 1 although its home in table 0 is the free end, which
       placement allows only while that home is full, so the layout fills it and then deletes the
       rule in its slot 0. The 20 rules are inserted, one of them is deleted, and the free end is
       broken and checked as above. The planner's move count is not seen at the ports, so these
       tests take the chain from the rule table and lane audits after the repaired insert
   * - ``top/test_top_audit_order.py``
     - audit reads queued right behind the command whose change they must see, with lookups on 83%
       of cycles. Eight rounds write a range entry, then queue a range swap and an audit read of
       that entry, two rounds on each field in turn. Eight rounds insert and then delete a rule in the
       overflow array, each followed by audit reads of its overflow entry and its rule table word.
       Every other round queues a route insert ahead, so that the ACL commands wait for their turn.
       Every read must return the word as the model holds it after the command ahead of it
   * - ``top/test_top_routes.py``
     - routes, next hops and groups written through commands under traffic with backpressure,
       the /0 default route, shared nodes, replace and insert/delete bursts faster than epochs
       drain, the cross-engine pairs, a full table with an insert right after a delete, free
       counts after everything is deleted and a FENCE, the route-change rate, and (selected with
       ``-m capacity``) the 1/16-scale capacity run on the generated mix in
       ``dv/tests/cases/dc_prefix_mix.py``, whose IPv6 share holds 30% /128 host routes that the
       run places through the host table and, of the rest, 11% long prefixes, followed by the
       changes at full occupancy described under Capacity at 1/16 scale. Three fast checks go with
       it: the mix's demand per node bank, extension bank and result table against the 1/16-scale
       depths (at most 1/1.4 of each depth) with every anchor of its /64s placed, the mix's /128
       routes placed by the host table model at 128 buckets per way with none refused, and a
       replay of the mix in the capacity test's order through the buddy allocator, host table and
       anchor table models, which must place every prefix at the 1/16-scale depths.
       ``test_trie_shape_on_model`` checks the trie arrays that the command runner counts for
       TABLE_FULL against that replay, for 2,111 random routes
   * - ``top/test_top_mixed.py``
     - the route and rule change rates with ECMP member commands in the same queue, at 83%
       offered load on the 1/16-scale build. Two 256-bucket groups are created, and blocks of 20
       IPv4 route changes, 5 ACL rule changes and one member add, swap or remove on a 256-bucket
       group are queued together with up to 16 commands open. Some of the routes point at the
       groups, and half of the lookups are aimed at the routes. Eight blocks run with the output
       ready on 70% of cycles and eight with it held ready. Each run must reach one route change
       per 1,800 cycles and one rule change per 18,000 cycles, counted from the first push to the
       last completion, and while the output is held ready the request port must never be low.
       Every result must match the model within its version window, results from the 256-bucket
       groups must be seen, and the free counts must be back at their reset values after
       everything is deleted
   * - ``top/test_top_rate.py``
     - the change rate targets on crowded tables. ``DenseRouteRateTest`` fills four IPv4 paths of
       the 1/16-scale build so that every node on a path holds all 15 internal prefixes and all 16
       children, and the stage-6 node all 16 /32 routes (724 routes). With lookups on 83% of cycles
       aimed at the paths and the output held ready, 30 inserts and deletes of the 700 prefixes whose
       change copies a full child or result array run one at a time, and then 200 with up to 16
       queued. Each change alone must complete within 1,800 cycles of its push, the queued run
       must reach one change per 1,800 cycles, and the request port must never be low.
       ``AclChainRateTest`` fills the protocol group of the small build with rules on six
       protocols, up to the first rule that would go to the overflow array. It then runs pairs of a
       rule delete and an insert, chosen with the placement reference so that the insert needs a
       cuckoo chain of two moves or more where one exists, with a route change every third pair:
       10 pairs one at a time and 50 with up to 8 queued. Each change alone must complete within
       18,000 cycles, the queued run must reach one change per 18,000 cycles, at least half of the
       inserts must have needed two moves or more, and every rule table entry is then audit-read
       against the placement
   * - ``top/test_top_reset.py``
     - ``ResetStateTest`` leaves state in every part of the block before a reset in mid-traffic:
       every RW register written, ``irq`` high, a double-bit and a single-bit error in spare next
       hops counted and logged, a lost pool bitmap word (``ALLOC_LOST``), ten completions unread,
       and beats 0x10 to 0x2F of a descriptor written without its last beat. Requests are offered
       in every cycle through the reset, and a completion read and a ``MISS_DATA`` write are offered
       in cycle 0. The read must answer SLVERR with zero data, its address and the write address
       must be taken in cycle 0, and every register of the map must read its reset value during
       init (``MISS_DATA`` as written). After init ``STATUS`` must read INIT_DONE and IDLE,
       ``IRQ_STATUS`` INIT_DONE alone with ``irq`` low throughout, every free count its reset value
       and ``ALLOC_LOST`` zero, and the broken next hops must audit-read clean and zero. The first
       push writes only the header and the last beat of a route delete, and it must complete as seq
       0 with the status of a descriptor whose other bytes are zero
   * - ``top/test_top_builds.py``
     - the builds at the ends of the parameter ranges (see the table below): the ``BUILD_``
       registers, routes of both families in the first and last VRF down to node bank 14, a group
       of the largest ECMP size (and a refused wide group where the largest is 64 buckets), a
       command for the VRF past the last, replaces and deletes under traffic, and free counts back
       at their reset values
   * - ``top/test_top_groups.py``
     - eight ACL groups, each with its own pattern, and the overflow array. Six flows each get one
       rule in every group and one in the overflow array, with priorities that often tie, so a
       lookup aimed at a flow is matched by nine rules and decided by the model's linear priority
       scan. Every rule table entry is audit-read against the placement, the placement must reach
       all eight groups and six overflow entries, and the use counts are read back. The rules of
       groups 0, 2, 4 and 6 and of the overflow array are then deleted under aimed traffic, the
       rest follow, and every rule is added again with new priorities and actions and checked the
       same way
   * - ``top/test_top_ranges.py``
     - all 64 entries of both range tables at 83% load with the output held ready. Every entry is
       written through the shadow and both fields are swapped. The destination field starts at
       0, ends at 65,535 and holds adjacent boundaries and an equal pair, whose lower entry no port
       selects. The source field starts at 1, so that port 0 gets the mask zero, and also ends at
       65,535. Bits 5 to 0 of a region's labels carry its index, bit 6 is set in every region, and
       bits 15 to 7 are fixed per index. Each of the 64 rules compares all 16 label bits of one
       destination index and of one source index, so a lookup hits a rule only when both ports
       fall in its pair of regions. The rule whose destination index sits in the shadowed entry
       compares the source labels alone. Lookups take a port at each
       boundary, one below and one above, and the other port inside the region that completes the
       rule (or at random on 15% of lookups). Every region and every such port of both fields must
       be hit by a result that carries its rule, or no rule below the lowest boundary. The tables
       are then rewritten under the same lookups: a shuffled destination layout with invalid
       entries and two pairs out of order, a swap of the source field while the destination shadow
       holds a sparse layout, writes to entries 127 and 104 and to field 255 and a swap of field 3
       (each BAD_COMMAND, and the entry its low bits name must not change), seven single-entry
       writes each followed at once by a swap (a write after a swap must start from the new active
       copy), swaps with nothing written, and both fill layouts written back in shuffled order.
       Audit reads of the active entries are compared with the model before and after the swaps. Every result must match the model at a version
       inside its window. The test logs the regions, boundaries and boundary ports hit in every
       layout, and the results whose window held a swap that changes their outcome
   * - ``top/test_top_host.py``
     - /128 routes over covering /64 and /0 routes under traffic, deletes that re-expose the
       covering route, host routes to every next-hop and group outcome, the statuses of /128
       commands and of /65 to /127, replace and insert/delete bursts on one /128, a fill of the ways
       whose first stash placement follows a chain that ran past its bound of 8 moves, the stash
       filled and TABLE_FULL changing nothing, every lane of both ways and the stash audited against
       the placement, a double-bit error injected in a way bucket (trap results, the logged address,
       ECC_ERROR for an insert that reads it, audit repair, then NOT_REPAIRED), stash entries read
       by audit and refused for write and repair, an audit write that points a way entry at
       another next hop, a ZERO_LANES write that clears a full bucket (its routes then absent and
       inserted again), a double-bit error repaired by audit write after a write of another lane
       gets ECC_ERROR, 400 random /128 commands mixed with shorter route changes and /64 routes
       over the host routes at 83% load with output backpressure, IPv4 lookups whose whole address
       field equals a /128 and IPv6 lookups with a VRF past the last (sharing the low VRF bits of a
       /128) that never hit the host table, and free counts, ``ACL_RULES_USED`` and
       ``ACL_OVERFLOW_USED`` at their reset values after everything is deleted and a FENCE.
       ``test_host_churn_on_model`` runs the /128 churn on the model alone and checks that it
       reaches every status, a cuckoo chain and the stash. The free-end case breaks the free end
       of a /128 chain of 1, 3 or 8 moves in the same way and with the same checks as the ACL one,
       then audits every lane of both ways and the stash. The chain of 8 moves runs alone, on the
       ACL case's bucket layout with addresses drawn for each home pair, and
       ``test_host_longest_chain_on_model`` places the same routes in the model alone.
       ``test_top_host_free_end_first_home_small`` does the same on the first-home layout of the ACL
       case, with the delete, and ``test_host_first_home_chain_on_model`` checks in the model alone
       that the chain starts in way 0 and ends in the deleted route's slot.
       ``test_trie_errors_on_model`` checks the ECC_ERROR rule for route commands of the trie (see
       the command runner above) with one stage-3 node broken. A /128 that
       needs no move is not run, because its word is staged at once and an injection waits for a
       staged word's commit
   * - ``top/test_top_long.py``
     - IPv6 prefixes of 65 to 127 bits at the top level under lookups at 83% load, with the
       model's anchor placement compared by audit reads of every lane of both anchor ways and the
       stash. ``test_top_long_small`` runs four cases: /128, /127, /65 and /64 routes on one key in
       every insert and delete order (``LongPrecedenceTest``), covering routes re-exposed across
       the /64 boundary (``LongReexposureTest``), /64s moved between inline and trie form and back,
       one held in the stash (``LongFormTest``), and equal latency, at most 64 cycles and equal to
       ``BUILD_LATENCY``, for IPv4, /64, /65, /96, /127 and /128 keys (``LongLatencyTest``).
       ``test_top_long_hundreds_small`` takes 200 /127 links under one /64 from inline to trie form
       and back to inline and gone, with every block found back. ``test_top_long_anchor_full_small``
       fills fresh /64s until the anchor table answers TABLE_FULL, checks that refused inserts
       change no free count or anchor word, and places a refused prefix once a stash entry is
       freed. ``test_top_long_moves_small`` lays out a chain of eight anchor moves and runs it with
       lookups on every moved entry. ``test_top_long_delete_all_small`` deletes walk, host and long
       routes of every form in two orders, with every free count at its reset value after each.
       ``test_top_long_errors_small`` breaks both anchor ways and every extension bank while eight
       anchors sit in the stash, which keep answering (``StashErrorTest``), and breaks a lane of an
       anchor bucket that straddles two entries, checking trap results, the logged address,
       ECC_ERROR for the commands that read it, a repair that leaves every entry invalid and the
       prefixes added again (``AnchorWordErrorTest``). ``test_top_long_churn_scale16`` runs random
       route commands with a large long-prefix share on the 1/16-scale build.
       ``test_top_long_ext0_small`` runs the small build with extension depth 0: UNSUPPORTED_LENGTH
       for every long-prefix command, BAD_COMMAND for audits of tables 44 to 61, no injection
       started there, and a latency of 41. Six model checks run the anchor word layout, the
       long-prefix model's statuses and precedence, the trie shape, the churn, the small-build
       fills and the eight-move chain without the design (``test_*_on_model``)
   * - ``top/test_top_handshake.py``
     - the route churn with random gaps on the AW, W and AR channels of both AXI ports and ready
       low on their B and R channels in about 60% of cycles, with every descriptor written in
       bursts of random order and length (zero beats left out, some beats written again in part,
       so the strobes must keep the other bytes) and ``SCRUB_INTERVAL`` written and read back
       alongside. A checker fails any B or R response that drops valid or changes its payload
       before it is taken or that is valid before the transfers it answers (AW and the last W
       beat, or AR), and any AXI4-Lite write response whose ``s_axil_bvalid`` does not rise two
       cycles after the later of its AW and W transfers while the B channel is free. The test
       fails if a response channel never stalled. A read of the command window, a read of the
       empty completion window, a write to the completion window and a descriptor in 4-byte beats
       must each answer SLVERR and leave ``CMD_NEXT_SEQ``, ``CPL_NEXT_SEQ`` and ``CPL_COUNT``
       unchanged, and four completions must read back in one 16-beat burst
   * - ``top/test_top_queues.py``
     - completion reads stopped under traffic until the completion queue holds 64 records, a
       route, a next-hop and a rule command wait in their engines, the dispatcher's own queue
       holds four NOPs with a fifth waiting, and the command queue is full with a push waiting.
       The queues are held full for 600 cycles, then every completion is read back in sequence
       order with the model's status. A second case fills the deferred-free queue as far as the
       engines can. Each of four rounds builds six IPv6 /64 routes with a root word each (so a
       delete unlinks 15 blocks), six overflow rules and six groups, aims lookups at the routes and
       queues every delete at once, either in turn by engine or with the route deletes first.
       ``EPOCH`` is read back to back during each burst, and the peak level must lie between 15
       and 60. After every delete and a FENCE, ``ACL_RULES_USED`` and ``ACL_OVERFLOW_USED`` must
       read zero and the free counts must be back at their reset values
   * - ``top/test_top_corner.py``
     - a stage-3 node broken by ``ECC_INJECT`` while commits run under traffic (trap results, the
       logged address, ECC_ERROR for every change whose path reads the node, for an insert of a
       sibling node and for a delete that empties one, which both copy it, and OK for the others, an
       audit write with the word read before, the refused changes added again), an audit repair
       queued behind the insert that reuses a corrupted free word (NOT_REPAIRED, the node stays),
       six deletes in a row at a full small build that each need the allocator reserve, and resets
       with commands and lookups in flight followed by a descriptor push and a register read
       accepted in cycle 0. ``test_top_corner_result_full_small`` fills the result table while the
       node banks still have room. Eight single /8 routes of one result word each go in first, then
       stage-1 nodes of all 15 prefixes from /8 to /11 until an insert is refused, then more single
       routes until one is refused. After a fence the result table must hold no free block but its
       reserve. Four deletes of a single route are each followed at once by the insert of another,
       which must wait for the freed word and return OK, and four deletes of a /11 from a full node
       must return OK and leave the reserve whole after a fence
   * - ``top/test_top_ecmp.py``
     - ECMP member removes that take the bucket pool's reserve and restore it, with lookups aimed
       at the group on about 80% of cycles. The pool always keeps eight spare class-5 blocks, so the
       test brings it to its reserve through the allocator error rules. Before each of 19 member
       swaps, every class-3 and class-4 bitmap word that holds a free block is broken by
       ``ECC_INJECT``, so the swap's allocation drops those blocks and splits a new class-5 block.
       Each group's bucket base is compared with the buddy rules after every swap, and each lost
       word must be logged with source allocator. A group create must then be refused with
       TABLE_FULL. Each remove is watched every cycle by backdoor: the descriptor must point at the
       reserve block and then back at the old block, the old block must first change at least 2
       cycles after the first commit (a lookup reads the pool 2 cycles after the descriptor) and
       before the second, and lookups of the group must have entered in at least 4 of the 13
       cycles whose descriptor read meets the first commit. Six removes run with the scrubber off.
       Further removes run with ``SCRUB_INTERVAL`` 1 and a single-bit error kept in every word of
       the old block, pushed when the scrubber's sweep will reach the old block at the first
       commit, until the sweep has been inside the old block between the two commits in 3 removes.
       The pool words of every group removed from are audit-read against the model, and the free
       counts of every allocator but the pool's must be back at their reset values at the end
   * - ``top/test_top_irq.py``
     - the ``irq`` output for each of the six ``IRQ_STATUS`` sources, under lookups at 83% load with
       the scoreboard on: INIT_DONE after the init sweep, COMPLETION by a route insert, ECC_SINGLE
       and ECC_DOUBLE by audit reads of spare next-hop entries broken by ``ECC_INJECT``, LOG_DROP by
       an uncorrectable read that finds the error log full, and ALLOC_LOST by a group create that
       finds a broken pool bitmap word. Each source is raised first with ``IRQ_ENABLE`` clear, where
       its bit must set while ``irq`` stays low, and then with only its own enable set, after a NOP
       whose completion must not raise ``irq``. INIT_DONE is set before any enable can be written,
       so its enable write is the source. The monitor samples ``irq`` in every cycle. It must be
       high no later than two cycles after the register response that first shows the source, stay
       high for 400 cycles until the bit is written 1, be low within two cycles of that write's
       response and stay low for 300 cycles. At every ``IRQ_STATUS`` read it must agree with the
       value read AND the enable within two cycles of the response. The specification gives no
       cycle count between a status bit and ``irq``, so the two cycles allow a registered bit and a
       registered output. ``test_top_irq_clear_race_small`` places a COMPLETION event in the cycle in
       which an ``IRQ_STATUS`` write of 1 to that bit is applied, the cycle after the later of its
       AW and W transfers, and one and two cycles before it. The completion queue is filled with
       NOPs first, so that a next-hop write stages its word and waits for its turn. Lookups then
       enter on every cycle with the output held ready, so that the write's commit token can enter
       only in one request gap, which the testbench places. The completion is posted in the cycle
       after its token enters, so the cycle after the gap is the event cycle. The port monitor records the cycle of the
       write's later AW or W transfer and the gap, and the case counts only when the two are the
       planned distance apart. The results of the lookups just before and after the gap must carry
       the old and the new next-hop data. With the event in the cycle the write is applied, the bit
       must read set and ``irq`` must be high from two cycles later. With the event one or two
       cycles before, the bit must read clear and ``irq`` low
   * - ``top/test_top_scrub.py``
     - scrub correction at ``SCRUB_INTERVAL`` 16 under IPv4 lookups on 83% of cycles, which read no
       node bank past the sixth. With the scrubber off, ``ECC_INJECT`` inverts one bit in words
       that hold data and that no lookup reads: two nodes of an IPv6 /64 route (node banks 10 and
       14), its root word and the result word of its stage-14 node, the descriptor and a pool word
       of a group that no route names, a spare next-hop entry,
       and two lanes in each of two ACL buckets that are not the home of a zero key, filled by audit
       write first. The ACL lanes are 0 and 17 in one bucket and 5 and 23, the last lane of slot 3,
       in the other. Each injection must invert exactly data bit 0 of its lane in the stored code,
       with the ACL lanes placed slot by slot. Each word must then be written back with its clean
       code within 1.5 times its bank's depth times 16 cycles, which leaves room for scrub reads
       that wait for a cycle that no lookup uses. The pool's sweep address must advance one word
       per 16 to 24 cycles, ``ECC_SINGLE_COUNT`` must equal the number of words
       and ``IRQ_STATUS`` must show ECC_SINGLE. A spare next-hop entry with two bits inverted must
       never be written, must be counted in ``ECC_DOUBLE_COUNT`` at least once and at most once per
       pass, and must be logged once with source scrub, and the corrected words must leave no log
       entry. Audit reads of every lane must then return a clean status and the data, and an audit
       repair clears the double-bit word.
       ``test_top_inject_every_target_small`` injects one bit into word 0 of every table and
       allocator bitmap of the small build. Each injection must end with GO at 0 and SKIPPED clear,
       with code bit 0 of that word inverted and word 0 of every other RAM unchanged.
       ``test_top_scrub_deferred_small`` defers a correction. ``ECC_INJECT`` puts a single-bit error
       in a stage-10 node of an IPv6 /64 route with the scrubber off. Completion reads stop until
       the completion queue is full, and then an IPv6 insert that changes another stage-10 node
       stages that node's word in node bank 10 and waits for its turn. After 3,000 cycles the
       scrubber is started at ``SCRUB_INTERVAL`` 2 under IPv4 lookups, which never read the bank.
       The collision shows at the testbench as ``ECC_SINGLE_COUNT`` reading 1 while the broken word
       keeps its error and the scrubber's sweep address stays on it for six bank passes. Completion
       reads then resume, and once the insert has committed the word must be rewritten with its
       clean code. ``ECC_SINGLE_COUNT`` must read 2, because the read that deferred and the read
       after the commit each count the word, and the log must stay empty. A second case writes
       ``SCRUB_INTERVAL`` 0 while the correction is deferred, and the word must keep its error
       after the commit, with the count still 1, until the scrubber is started again. Lookups of
       both families aimed at every route must then leave every count at 0
   * - ``top/test_top_pool.py``
     - finding 6 of :doc:`design_review` on the ``small_groups8`` build, whose pool holds 24 blocks
       of 256 buckets for 16 groups. Sixteen groups of 64 buckets fill the four lowest blocks, and
       twelve are deleted so that one group stays alone in each of those blocks, at bucket offsets
       0, 64, 128 and 192. The twelve are created again with 256 buckets, and then the four others
       are deleted and created with 256 buckets, two with a fence in between and two back to back.
       A member add, swap or remove then runs on every group back to back. Every command must
       return OK, lookups aimed at one route per group must match the model, and after each step
       the pool's free counts and every group's block are compared with the buddy rules, or where
       deferred frees decide the block, every group must hold an aligned block of its own with
       eight blocks free. With one block per group, as before the fix, the twelfth create of 256
       buckets would have needed the reserve. The allocator takes the lowest free block of the
       smallest class, so with 16 group IDs commands can leave at most four groups alone in their
       blocks
   * - ``top/test_top_default.py``
     - the default build, selected with ``-m long`` and left out of ``make test``. After the init
       sweep of 262,144 cycles, about 390 random route inserts of both families in seven VRFs from 0
       to 255 run under lookups at 83% load with output backpressure. Then 24 host rules go into
       ACL group 0 and 129 rules that cover no group pattern are inserted in rule ID order. The
       overflow array takes each at its lowest free entry, so the first 128 fill entries 0 to 127
       and the last must return TABLE_FULL. The rule table entries and all lanes of overflow entries
       0, 7, 8, 64, 126 and 127 are audit-read against the placement, the use counts are read, and
       lookups are aimed at the 120 rules in entries 8 to 127, which the other builds lack. Every
       result is checked by the scoreboard, and the free counts must be back at their reset values
       after everything is deleted
   * - ``top/test_top_capacity.py``
     - the full-size capacity run on the default build, selected with ``-m capacity`` (``make
       capacity-full``) and left out of ``make test``. After the init sweep, the next hops of the
       route stimulus, the port regions and the eight group patterns of the rule set are written.
       The 4,096 groups of ``dv/tests/cases/ecmp_group_set.py`` (about half of them of 256
       buckets, each created with 2 to 48 members) are created first. The full-size data-center
       mix follows (131,072 IPv4 and 32,768 IPv6 prefixes over all 256 VRFs, 30% of the IPv6 share
       /128 host routes, 5% of the routes pointing at one of the groups), inserted in the
       generator's order, and then the 8,192-rule set. Every group create, route insert and rule
       insert must return OK, and each TABLE_FULL is counted per table. Every overflow entry is
       audit-read and the count compared with ``ACL_OVERFLOW_USED``, and at least 90% of the rules
       must be placed outside the overflow array. After a fence the free counts of every allocator
       are read and printed with the words in use. Lookups are then aimed at 8 routes of every VRF
       and family (all of them where a VRF has fewer), at 2,048 routes that point at a group and at
       2,048 rules, and every result is checked against the model. Everything is then deleted
       (rules, routes in random order, groups), and after a fence every free count must be back at
       its reset value and the ACL use counts at zero. Commands run 24 at a time with no lookup in
       flight, so completions are dated by the ``CPL_COUNT`` read alone
   * - ``top/test_top_netlist.py``
     - the synthesized whole-chip netlist of ``make synth-small``, outside ``make test``.
       ``make netlist-sim`` runs ``RouteChurnTest`` of ``top/test_top_routes.py`` on it in
       Verilator, and ``make netlist-reset`` starts it from unknown state in Icarus. There every
       valid and ready output and ``irq`` must be known from the last reset cycle on, through the
       init sweep, until three lookups sent when the request port opens have left with the model's
       results. ``make netlist-sim`` builds one Verilator library per kept module of the netlist
       (``dv/netlist.mk``), and a library or top model whose instance of a child misses a pin, has
       a pin the child lacks, leaves a pin empty or differs in width stops the build

Build ranges
~~~~~~~~~~~~

The ends of every tested parameter range run at the top level. The variants are the small preset
with override defines, passed by ``dv/tests/top/build_variants.py``.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Parameter
     - Low end
     - High end
   * - VRF count
     - 1 (``min``)
     - 1,024 (``small_vrf1024``, ``max``)
   * - Node bank depth
     - 32 (``min``)
     - 131,072 for node bank 14 (``small_vrf1024``, ``max``)
   * - ACL groups
     - 2 (``min``, ``small``)
     - 8 (``small_groups8``, ``max``, ``scale16``)
   * - ECMP buckets per group
     - 64 (``min``, ``small``)
     - 256 (``small_groups8``, ``max``, ``scale16``)
   * - Extension depth
     - 0 (``min``, ``small_ext0``)
     - 256 (``scale16``)

``small_vrf1024`` sets ``APL_VRF_COUNT=1024`` and ``APL_NODE_DEPTH_14=131072``, ``small_groups8``
sets ``APL_ACL_GROUPS=8`` and ``APL_ECMP_MAX_BUCKETS=256``, and ``small_ext0`` sets
``APL_EXT_DEPTH=0``. The default build's extension depth of 4,096 runs at the top level only outside
``make test``, in ``test_top_default.py`` and ``make capacity-full``. A 1,024-VRF build sweeps
524,288 root words after reset, and the testbench samples every cycle of it. Both 1,024-VRF builds
(``small_vrf1024`` and ``max``, which combines both variants) therefore run only with ``pytest -m
long dv/tests/top/test_top_builds.py``, outside ``make test``. On tree ``68a12f3`` that run took 941
seconds on one core for both builds, of which the ``max`` model build took 370 seconds and its run
188 seconds.

Checks shown to fail
~~~~~~~~~~~~~~~~~~~~

The TABLE_FULL and ECC_ERROR rules of the command runner and the free-end tests of the first home
were each run once with a temporary edit that a correct check must fail on. The edits were undone
and are not part of the repository. Each run was on the small build at tree ``645d674``, apart
from the model test of the last row.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Check
     - Temporary edit
     - Result
   * - TABLE_FULL ruled out by the array bound
     - ``RouteChurnTest`` pushes its tenth valid route insert with VRF 0x3FF, which the block
       refuses with BAD_COMMAND and no change, and the runner reads that status back as TABLE_FULL
     - fails on that insert (status OK expected). With the runner of ``ed7199a`` the same edit
       passes, with one insert TABLE_FULL counted and 0 mismatches in 8,837 lookups
   * - TABLE_FULL shown by the free counts
     - the count check also refuses the reserve block, a count of 1 in the largest class
     - ``FullTableTest`` fails on all 17 of its TABLE_FULL answers
   * - free end of an 8-move chain from the first home
     - the model is not told that the free end was broken
     - ``AclFreeEndFirstHomeTest`` and ``HostFreeEndFirstHomeTest`` fail on the insert's ECC_ERROR
       (OK expected) and on the trap results of lookups that read the broken bucket
   * - ECC_ERROR of route commands of the trie
     - ``test_trie_errors_on_model`` run with the rule of ``ed7199a``, which took ECC_ERROR for any
       broken word of the command's VRF and family
     - fails on its first case, an insert whose path holds the broken node answered OK. The old
       rule also takes ECC_ERROR for an insert of 10.16.0.0/12 and a delete of 192.168.1.0/24,
       which read no broken word

Capacity at 1/16 scale
~~~~~~~~~~~~~~~~~~~~~~

``make capacity`` runs ``CapacityTest`` of ``top/test_top_routes.py`` on the 1/16-scale build. It
inserts the data-center mix with no lookup running and looks up 3,000 of its routes. It then brings
every table to its full point. Every ECMP group of the generated group set is created, the port
regions and group patterns are written and the 512-rule set is inserted, so that every group ID and
every rule ID is in use. A second mix, spread over all 16 VRFs, is inserted until the trie answers
TABLE_FULL, and its /128 routes until the host table model refuses one. Six bucket rules then give
their IDs to rules on DSCP and family alone, which no group pattern covers, until the overflow array
holds all 8 entries.

Lookups then run at 83% offered load with the output ready on 70% of cycles. About a third of them
are aimed at the prefixes that the current round changes and 15% at the flows of the rule it
changes. At the full point, and again after the changes, the test inserts four new trie routes that
need a block of a class that the free counts show is not free outside the reserve, four /128 routes
that the host table model cannot place, and a rule that can only go to the full overflow array. Each
of them must end in TABLE_FULL, and the free counts and ACL use counts read after a fence must be
unchanged. The changes run in 100 rounds with up to 16 commands open. A round replaces five routes
(one of them a /128 route, one pointed at an ECMP group), deletes five routes (one a /128 route) and
inserts either the same prefix or a new one of the same family and length from a third mix, swaps
one rule for itself or for another rule under the same ID, and on every third round adds, removes
or swaps a member of the group that the round points a route at. A trie insert may end in
TABLE_FULL where the free counts show it, as in the other route tests, and a /128 or rule insert
where the model says so. The route or rule that such an insert was to replace is put back in the
next round, so that the tables stay at their full point.

The table gives the run on the tree of ``6ee097b``. The run took 864 s and 1,349,703 cycles on one
core (peak 470 MB) after a model build of 446 s, against 534 s and 1,020,480 cycles for the run
before the changes at full occupancy were added. The full point is reached in node bank 4 only, whose 16-node child arrays hold the /20
to /23 routes under the pods' /16 nodes. The other node banks and the result table stay below 75%.
The bucket pool holds 59.8% of its words, because the group set has 131 groups of 64 buckets and the
pool is sized for every group at 256, and the 512 rules fill about a quarter of the ACL bucket slots.
So neither the pool nor the bucket tables reach their TABLE_FULL point in this run, and no cuckoo
chain runs against full buckets.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Measured
   * - Group and rule fill
     - 256 ECMP groups (125 of 256 buckets, 131 of 64) and 512 rules in 128,806 cycles, 2 rules in
       the overflow array
   * - Top-up to the full point
     - 718 trie routes of the second mix in 55,896 cycles, the last batch with 2 inserts answered
       TABLE_FULL and shown by the free counts, then 359 /128 routes in 23,010 cycles up to the
       model's first TABLE_FULL. The tables then hold 8,784 IPv4 and 1,562 IPv6 trie routes and
       971 /128 routes (963 way slots and all 8 stash entries)
   * - Free counts before the changes
     - node bank 4 at 935 of 1,024 words (91.3%), with no free 16-node block outside the reserve;
       node bank 5 at 73.4%, the result table at 66.2%, the bucket pool at 59.8%
   * - Inserts where the table is full
     - 8 trie, 8 /128 and 2 rule inserts, half at the full point and half after the changes, all
       TABLE_FULL, with the free counts and ACL use counts unchanged after a fence
   * - Trie route commands of the 100 rounds
     - 400 replaces and 500 deletes OK; 230 inserts of the deleted prefix (227 OK, 3 TABLE_FULL),
       270 of a new prefix (150 OK, 120 TABLE_FULL) and 249 put-backs (120 OK, 129 TABLE_FULL, a few
       routes refused round after round). Every TABLE_FULL of the run (262) was shown by the free
       counts
   * - /128, rule and member commands of the 100 rounds
     - /128 routes: 100 replaces, 100 deletes, 46 inserts of the deleted address, 54 of a new one
       (39 OK, 15 TABLE_FULL) and 15 put-backs, all as the model decided. Rules: 100 deletes, 51
       inserts of the same rule, 49 of another rule under the ID (48 OK, 1 TABLE_FULL) and 1
       put-back. Members: 8 adds, 12 removes and 14 swaps, all OK
   * - Lookups during the changes
     - 180,852 checked in 258,314 cycles, requests accepted in 70.0% of cycles, 0 lost, 0
       mismatches, none back in version. 178,963 results had a change inside their window, and for
       6,187 of them the model's result differs across the window. 0 cycles of ``s_axis_req_tready``
       low while ``m_axis_res_tready`` is high
   * - Free counts after the changes
     - node bank 4 at 1,008 of 1,024 words (98.4%), with no free block outside the reserve, and 47
       of the 96 counts different from before. 8,781 IPv4 routes, because 3 deleted routes could not
       be put back, 1,562 IPv6 trie routes and 971 /128 routes

Full-size capacity
~~~~~~~~~~~~~~~~~~

``make capacity-full`` fills the default build as described for ``top/test_top_capacity.py``.
The tables give the run on the tree of ``86036e8``, with the same figures as the earlier run on
``ea1eee9``. It took 3 h 35 min on one core beside layout runs and ``make ci`` (the run on
``ea1eee9`` took 2 h 52 min, 10,311 s wall, 10,175 s CPU, peak 310 MB) and about 31 million
cycles: the init sweep of 262,156 cycles, about 16.7 million for the fill and the lookups and 14.35
million for the deletes.

.. list-table::
   :header-rows: 1
   :widths: 40 44 16

   * - Table
     - Inserted
     - TABLE_FULL
   * - ECMP groups
     - 4,096 (2,062 of 256 buckets, 2,034 of 64)
     - 0
   * - IPv4 routes
     - 131,072
     - 0
   * - IPv6 routes up to /64
     - 23,040
     - 0
   * - IPv6 /128 routes (host table)
     - 9,728
     - 0
   * - ACL rules
     - 8,192 (8,138 in the groups, 54 in the overflow array)
     - 0

After the fill the fullest banks were these. The other node banks were at 44.5% (node bank 14) or less.

.. list-table::
   :header-rows: 1
   :widths: 40 44 16

   * - Bank
     - In use
     - Use
   * - Node bank 5
     - 92,773 of 131,072 words
     - 70.8%
   * - Node bank 4
     - 11,199 of 16,384 words
     - 68.4%
   * - ECMP bucket pool
     - 82,256 of 131,328 words
     - 62.6%
   * - Result table
     - 162,340 of 262,144 words
     - 61.9%
   * - Host table ways
     - 9,728 of 16,384 slots (stash unused)
     - 59.4%
   * - Node bank 6
     - 14,987 of 32,768 words
     - 45.7%

The 8,192 lookups (8 routes of every VRF and family, 2,048 routes that point at a group and 2,048
rules) all matched the model, and none was lost. After every rule, route and group was deleted and a fence completed, all 96 free counts read back at their reset values and both ACL use counts at zero.

Coverage
--------

``make test`` builds every model with ``--coverage-line --coverage-user`` (set ``APL_COVERAGE``
to an empty value to build without), so the coverage comes from the same runs and the suite runs
once. Each run is listed in ``build/coverage/runs.txt`` before it starts and leaves its own
coverage file in ``build/coverage/runs``. ``make coverage`` merges these files with
``verilator_coverage``, writes an lcov file, and reports line and branch coverage of ``rtl/``
alone, because the bound checkers are not shipped. A line counts when a line point on it was hit.
A branch is an arm of an ``if``, ``case`` or ``?:`` that ``verilator_coverage`` writes as a branch
record. The report fails when a listed run left no coverage file, when a line of the merged or
lcov file cannot be parsed, or when a cover statement of the table below is absent from the
merged file.

Exclusions are listed in ``doc/coverage_waivers.txt``, one a line with the file, an optional line
range and the reason, and the report drops their points and names any waiver that matches none.
A line that begins with ``cover`` excludes a per-instance cover point instead. It names the
checker and statement, an instance pattern (``fnmatch``) and the reason. The report prints the
point as excluded with its reason, and fails when an excluded point was hit.

Verilator puts line points into the body of a constant function, which runs only while the model
is built, and it puts none on a continuous assignment. The report therefore drops the points of a
function when no built model under ``build/sim/models`` has code that counts any of them, and it
prints how many were dropped. A file left with no point is listed by name. These are ``apl_crc``,
``apl_secded_enc`` and ``apl_popcount``, whose logic is continuous assignments and is checked by
the primitive tests below, and packages that hold only constant functions.

``make coverage-check`` fails when lines or branches are below 90% and lists the files and lines
that lose the most points. ``make ci`` runs both after the tests. The baseline runs of ``make
mutants`` use the coverage models of ``make test`` but leave their counts out
(``APL_COVERAGE_DISCARD``), so a later ``make coverage`` still reports the runs of ``make test``.

The primitive tests under ``dv/tests/unit/common`` use the stock runner and add no coverage.

Cover points
~~~~~~~~~~~~

Each cover point of the test plan is a ``cover property`` in a bound checker, counted over every
instance and build, and ``make coverage`` prints each one as hit or missed.
Verilator sums a cover statement over every instance of one parameter set, so a checker that is
reported for each instance must differ in its parameters. ``apl_fifo_chk`` therefore takes the
entry width besides the depth, and each ``apl_queue_fill_chk`` has its own depth or mode.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Checker
     - Statement
   * - A maintenance access meets a lookup read or a commit on one bank port
     - ``apl_table_bank_chk``
     - ``cover_maint_meets_lookup``, ``cover_maint_meets_commit``
   * - Commits of two engines meet at the commit sequencer
     - ``apl_control_chk``
     - ``cover_commits_meet``
   * - A FIFO or queue is full with input waiting (reported for each instance)
     - ``apl_fifo_chk``
     - ``cover_full``
   * - A queue whose producer holds its entry while the queue is full (the dispatcher's order and
       own queues, the completion queue) is full with an entry waiting (reported for each
       instance)
     - ``apl_queue_fill_chk``
     - ``cover_full_waiting``
   * - A cuckoo chain is found at its bound, or fails
     - ``apl_cuckoo_plan_chk``
     - ``cover_chain_at_bound``, ``cover_chain_failed``
   * - The host stash is full
     - ``apl_host_stash_chk``
     - ``cover_stash_full``
   * - The epoch counter wraps
     - ``apl_epoch_counter_chk``
     - ``cover_epoch_wrap``
   * - The deferred-free queue is full, and a free is held back
     - ``apl_epoch_unit_chk``
     - ``cover_deferred_full``, ``cover_free_stalled``
   * - An uncorrectable lookup read in each table family (root and short blocks, node banks,
       result table, host ways, ECMP group, bucket and next-hop tables, ACL rule and bucket
       tables)
     - ``apl_table_bank_chk``
     - ``cover_double_error`` in the family's generate block
   * - Reset with lookups in flight, and with a command at the head of the queue
     - ``apl_intake_chk``, ``apl_control_chk``
     - ``cover_reset_in_traffic``, ``cover_reset_with_command``

The RAM queue inside the command queue is never full while a push is offered, because the command
queue also counts the descriptors in the dispatcher's skid buffer and takes no push at 32, so its
full point is excluded. ``test_queue_full`` fills the command queue itself with a push waiting.

Without long prefixes the deferred-free queue cannot fill at the top level, so its full point there
is excluded. A freeing commit enters only when the epoch after the current one has no lookups and no
pending frees. The sequencer files a commit's frees before the commit waits, so frees wait under at
most four epochs, and each of those holds the frees of one commit. A command on a prefix of up to 64
bits files at most 15 blocks, and the other engines file one per commit, so the queue then holds at
most 60 of its 64 entries. ``u_deferred_top_fill_chk`` (``apl_queue_fill_chk`` bound in ``apl_top``)
asserts that level and that no free is offered to a full queue. A long-prefix command files up to 16
blocks, and the change of a trie back to inline form up to 31, so in a build with the extension this
argument no longer keeps the level at 60 or the queue from filling. The sequencer holds a freeing
commit until the queue has room for its frees, so a full queue would stall commands only. Neither
the checker's level nor the exclusion in ``doc/coverage_waivers.txt`` allows for this yet, and no
run recorded here takes the queue past 60. The epoch unit test fills the queue by holding back an
allocator, which covers ``cover_deferred_full`` and ``cover_free_stalled``.

The heaviest filing of ``test_top_queues.py`` is one route delete's 15 frees followed by a rule
delete and a group delete, 17 entries in all, and its deferred-free case reaches it. The route
engine starts its next command only after its commit is written, and in that case no second route
delete committed before the first one's frees had left the queue (the rounds with route deletes
back to back peaked at 16). The top-level bound is therefore exercised at 17, well short of 60.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn with ``shuf`` across the units, 30 at
first and more as each new unit's own tests passed. They are deliberate test bugs, each applied
only to a copy under ``build/mutants``. Rows m021, m024 and m037 left the table because they did not build, m023
and m031 because their lines went with the ECMP member CAM, and m028 and m052 because their lines
went when the route engine's issue unit and the host table update were generalised for long
prefixes. Rows m001 and m049 follow the registers that replaced their lines (the epoch counter's
busy flag and the host update's finish valid) with the same fault. Each row names the narrowest test
that kills it: a pytest node, optionally followed by one cocotb test of that node. ``make
mutants`` builds every mutant and runs only that test, stopping at its first failure, and in the
same pool runs each named test once on the unchanged design. A kill counts only where that
baseline passes.

A mutant is built without coverage, because it never reports any. The baselines run on the models
that ``make test`` built in place, so they compile nothing when the tests ran first. One mutant of
each pytest node starts before the others, so that the later mutants of that node find in ccache the
objects that their fault leaves unchanged. Note that a fault which adds or removes a variable of the
model changes its class header, which the precompiled header includes, so every file of such a
mutant is compiled again. Only a failing test or the
cycle watchdog counts as a kill. A run past 20 minutes is reported as a timeout, which fails the
target.

One row (m010) survives its test and is waived as equivalent. ``make mutants-equivalent``
proves it with eqy and runs outside ``make ci``. It plants the fault in a copy under
``build/mutants-equivalent`` as ``make mutants`` does, and checks that copy against the
repository on the result stage of the small build (``dv/mutants/equivalent/m010.eqy``). Every
partition is proved with the sby strategy by k-induction of depth 6, so a pass holds for every
cycle. As eqy does by default, the original design starts in an unknown state and is compared
wherever its bits are known. The target fails unless eqy reports every partition proved, so an
error, a counterexample or an undecided partition fails it.

The fault changes the ACL fields of a lookup with an ACL ECC error, which the merge replaces with
the trap result, and the fields of an empty slot, which the output FIFO never stores. The
next-hop read alone is not equivalent, because it also changes the next-hop address that it drives
while it issues no read. Run by hand on that module with the same script, eqy finds that port
different. The proof leaves the next-hop read, the merge and the merge's valid flop unmatched, so that they
are checked through the FIFO entries, the table macros' pins and the stage's ports. The table
macros are black boxes whose pins are compared in every cycle, and names are kept only on ports
and flop outputs, so that the partitions form around state. On the tree of ``e2e6a17`` eqy proved
all 1,998 partitions in 36 minutes (1,058 seconds of CPU time) on one core shared with other jobs.

Rows m053 and m054 were not drawn. They are placed by hand on the credit bypass of the intake,
and both name the output pulse case of ``top/test_top_backpressure.py``. m053 takes
``s_axis_req_tready`` from the registered credit check alone. m054 adds the credit of a leaving
result twice. Run by hand through the runner's own functions on the tree of ``ecda266``, both are
killed in the first output pulse after intake stops, m053 by the scoreboard's count and the flow
checker's ready assertion, and m054 by the scoreboard's ready rule and the intake checker's
assertion that a leaving credit counts once. Each was also run on a copy without the bound
checkers, where the testbench alone must catch it. m053 then takes a request in none of the 200
one-cycle pulses. m054 lets A(t) - L(t) reach 1,641 against the 64 entries of the output FIFO,
and 1,539 lookups never come out, so the test fails on lost results.

Rows m055 and m056 were not drawn either. They are placed by hand on the ACL slot port, whose lines
came after the draws. m055 takes the overflow array's ready whenever no bucket table is addressed,
so an index past the overflow array is granted, and ``unit/acl/test_acl_lookup.py``
(``acl_slot_bank_range``) kills it on the first such index. m056 drops the valid mask of the
answer merge, so the fields of banks that do not answer reach the engine, and the first insert of
``unit/acl_engine/test_acl_engine.py`` (``acl_statuses``) stops on ``apl_cuckoo_plan_chk``. Both
were run by hand through the runner's own functions.

Row m057 is placed by hand on the ACL engine's commit wait. It sends the engine back to idle as
soon as a range swap's commit is granted, before the front end has copied the table, and
``unit/acl_engine/test_acl_engine.py`` (``acl_ranges``) kills it at the first audit read queued
right behind a swap, which returns the old entry. It was run through the runner's own functions,
and the test passed on the unchanged design.

Row m058 is placed by hand on the result stage's add of the extension's result base and offset.
It ORs the two, which differs from the sum only where the offset carries into the base, and
``unit/result/test_result_stage.py`` (``random_backpressure``) kills it at the first trie match
whose base and offset carry. The testbench splits each extension pointer into a random offset and
the base that sums to it, wrapping below zero, and the test fails unless some pointers carried and
wrapped. It was run by hand on a copy with the pytest node and cocotb filter of the runner.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Yosys reads the RTL through its
slang front end, and each property is an immediate assertion in a clocked block, because the proof
flow takes no SVA sequences or implications. The target fails unless every task reports PASS, so a
missing tool, an elaboration error, a counterexample or an undecided proof fails it. The ten
tasks run one after another. On the tree of ``3f32e44`` they took 80 seconds (79 seconds of CPU
time) on one core of an 8-core machine shared with other jobs, 52 of them in the two unbounded
visibility proofs. Run directories are written to ``build/formal``.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Engine
     - Status
   * - Reclamation safety
     - ``apl_epoch_formal``
     - abc pdr
     - Proven (unbounded)
   * - Bucket-only ECMP member remove, add and swap
     - ``apl_ecmp_formal``
     - smtbmc yices, k-induction
     - Proven (unbounded, induction at depth 3)
   * - Make-before-break visibility, error report and placement of a cuckoo chain
     - ``apl_mover_formal``
     - abc pdr, and abc bmc3
     - Proven (unbounded) at chains of two moves, and of three with ``make formal-unbounded``.
       Bounded at depth 24 (host) and 25 (ACL)

Reclamation safety
~~~~~~~~~~~~~~~~~~

The harness holds the epoch unit (``apl_epoch_unit`` with its 64-entry deferred-free queue, as
built) and replaces the front end with its own count of lookups in flight per epoch, which drives
``current`` and ``busy``. Lookup entry, retirement, epoch advance, filing and every release ready
and busy bit are free inputs. The environment keeps these rules:

* A lookup retires only from an epoch that has one in flight.
* At most 4 lookups are in flight. The unit sees only the busy flags, and 4 lookups can hold every
  busy pattern.
* The epoch advances only while ``epoch_can_advance`` is asserted.
* A free is filed under the current epoch, for any allocator id below 17.

For every filing epoch f, the harness counts the lookups of each epoch that entered by the latest
filing under f, charging each retirement to the oldest lookup of its epoch. These are the only
lookups that can still read a block filed under f. The proven assertions are:

* Whenever a block is released, every such count of the epoch carried by the queue head is zero.
* ``release_valid`` has at most one bit set.
* ``deferred_level`` never exceeds 64.
* Each count stays within the lookups in flight of its epoch, and a reader of a filing epoch is
  never nearer the current epoch than the filing epoch itself.

The harness reads the head epoch through a hierarchical reference, so the proof rests on the
queue keeping each free and its epoch in one word. A cover task reaches a release while newer
lookups are in flight and a release after the epoch counter has wrapped. When the lag comparison
in the unit is weakened from ``>=`` to ``>`` in a copy, abc pdr finds a counterexample in frame 4.
The same release rule is checked as concurrent SVA in simulation by ``apl_epoch_unit_chk``.

Bucket-only ECMP updates
~~~~~~~~~~~~~~~~~~~~~~~~

The harness holds the bucket map (``apl_ecmp_map``) of the small build, a 64-bucket group, and
follows the manager through one member command, a remove, an add or a swap, chosen at the clear.
Each command runs a clear, the count pass with its member while the 8 bucket words are loaded,
and then its own pass. Every bucket word, the member, the replacement, each pick with its key,
each give with its bucket and the watched bucket are free inputs. The member list is left out, so
a pick or a give may come at any time the list can send one, which covers every answer it can
give. The environment keeps these rules:

* The passes come in the manager's order, and the last pass starts only once the count pass is
  done and every word is loaded.
* Each bucket word is loaded once, during the count pass.
* The member and the replacement are held from the count pass to the end of the command.
* Picks come only during a remove pass. Gives come only for an add, once the count is done.
* The watched bucket is below 64 and never changes.

The proven assertion is that, from the load of its word until the next clear, the watched bucket
keeps its loaded value unless the command may change it. A remove may change it only if it held
the member. A swap may change it only from the member to the replacement, and an add only to the
new member. The harness reads the map's marks, load flags and mode through hierarchical
references and asserts how they stand in each phase, which makes the property inductive at
depth 3. A cover task reaches a marked bucket of the removed member. No cover reaches a finished
command, because the 64-cycle count pass makes that trace about 75 cycles long, and a cover run
at depth 80 had not decided step 74 after ten minutes.

Each command was checked once against a fault planted in a copy of the map. For each of them the
induction no longer closes, so ``make formal`` fails:

.. list-table::
   :header-rows: 1

   * - Command
     - Fault in the copy
   * - Remove
     - The pick write is moved to the next word.
   * - Swap
     - The swap pass writes the replacement into buckets that do not hold the member.
   * - Add
     - A give writes the replacement input instead of the new member.

The proof shows that each command changes only the buckets it hands on. It does not show that
the member list picks the buckets that the reassignment rule names, which the ECMP tests check
against the reference model.

Make-before-break visibility
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host table and the ACL bucket tables run their cuckoo chains through one mover
(``apl_mover``). The harness holds it with its type parameter set to a 3-bit entry, two slots per
bucket, two buckets per table and chains of up to two moves. The copying does not depend on the
entry's contents, so the narrow entry loses nothing. The harness drives the mover from an
abstract bank and watches one entry of the chain, chosen at the start, in its two homes: its slot
at the start and the next position of the chain. The bank keeps the two watched slots and answers
every other slot of a word with free data. That data never equals the watched entry, because a
rule is held in one slot only. With ``SLICED`` set, as the ACL engine builds the mover, every
request carries one slot (``req_slot``), a read returns that slot only, and a write or stage
changes only the addressed slot at its RAM access, which is how the bank merges a slot into the
stored word. These are free inputs:

* The start, the plan, the item, the watched position and the two watched entries.
* The grant of a free slot to a request, with at most two requests open.
* The cycle of each request's RAM access, in order, and the cycle of its answer, in order and
  strictly after its access. A write acknowledge therefore always follows the RAM write.
* The ECC status of every answer. An uncorrectable answer to a read carries free data in every
  slot. In the ACL build a slot write or stage can also be answered as uncorrectable, which is how
  the bank reports a double-bit error kept in the lanes of another slot. In the host build a write
  or stage replaces every lane of the word, so its answer is never uncorrectable.

A stage is counted as committed at its RAM access, which is the earliest that the commit can
overwrite the old copy. The plan keeps the planner's rules, which ``apl_cuckoo_plan_chk`` asserts
in simulation: consecutive positions lie in different tables and no position repeats. The plan
is held while the mover is busy. The watched entry is never zero, because the clear writes zero,
and it differs from the entry in its new home and from the item.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Assertion
     - Rule
   * - Visibility
     - On every cycle from the start of a chain to the next start, the watched entry is in one of
       its two homes.
   * - Error report
     - A chain in which a read, or a slot write other than a clear, was answered as uncorrectable
       ends with ``error`` set, which the engines complete as ECC_ERROR.
   * - Placement
     - When the chain ends, the watched entry is in exactly one home. It is in its new home if and
       only if the write of its move was answered without an uncorrectable error, and a chain that
       ends without error has moved it.

A lookup reads both homes in the same cycle, so the visibility assertion keeps the entry visible
to every lookup. It counts a copy in an uncorrectable word as well, because a lookup that reads
such a word traps whatever either home holds. A mover that ignored the uncorrectable answer of a
slot write therefore keeps the entry visible, but it leaves the entry in the wrong home, which the
placement assertion finds. The placement rule is the table of uncorrectable words in
:doc:`architecture` (section ACL update engine) as seen from one entry. A move whose write was
answered as uncorrectable is undone by clearing its new slot, and a move that was acknowledged is
kept while its stale copy is cleared.

The mover is checked as the host table builds it (``RELOCATE`` and ``SLICED`` clear) and as the
ACL engine builds it (both set). In the ACL build the relocations' done and error inputs are free
as well, so the check also covers the clear after a relocation error. Each build has a bounded
task with abc bmc3 at a depth that holds a whole chain, an unbounded task with abc pdr and a cover
task. The pdr tasks prove every assertion for every depth at this size.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - CPU time
   * - ``prove`` (host)
     - abc bmc3
     - Pass, depth 24
     - 20 s
   * - ``unbounded`` (host)
     - abc pdr
     - Proven (unbounded)
     - 35 s
   * - ``acl_prove``
     - abc bmc3
     - Pass, depth 25
     - 9 s
   * - ``acl_unbounded``
     - abc pdr
     - Proven (unbounded)
     - 17 s

The CPU times are those of ``make formal`` on the tree of ``3f32e44``, but for the two bounded
tasks, which were timed again when their depths grew by four because the mover sends its second
read only after the first answer. In four runs of the same
harness, the host pdr task took between 35 and 51 seconds. The chain steps below come from the cover tasks (``cover`` and
``acl_cover``), so each bounded depth covers a whole chain at this size.

.. list-table::
   :header-rows: 1

   * - Task
     - Longest chain finished at
     - Stopped chain cleared at
     - Planted fault
     - Found at
   * - ``prove`` (host)
     - step 21
     - step 18
     - The mover copies from the target word instead of the source word.
     - step 12
   * - ``acl_prove``
     - step 22
     - step 18
     - The mover leaves the write wait in the cycle after a write's grant, without the
       acknowledgement, and goes on to overwrite or clear the old copy.
     - step 16

``acl_cover`` also reaches, at step 13, the clear of a new copy whose slot write was answered as
uncorrectable. Each fault was applied once to a copy of the mover, before the error report and
placement assertions were added. In the ACL build, the target-word fault of the host row and a slot
index that picks the slot instead of the one slot on the port were also found, both at step 13.

Two faults that ignore an uncorrectable answer were then applied to a copy of the mover, one at a
time. The first touches only the ACL build, because the host build takes no error from a write
answer. The tasks fail on them as follows:

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Bounded task
     - Unbounded task
   * - The write answer is never taken as lost (``write_lost`` tied low), so the chain goes on
       after a slot write answered as uncorrectable
     - ``acl_prove``: error report and placement fail at step 14
     - ``acl_unbounded``: error report fails at step 20
   * - The wait for the reads tests only the flag of earlier answers (``fault``), so the last
       read's own uncorrectable answer is ignored
     - ``prove`` and ``acl_prove``: visibility fails at steps 12 and 13
     - ``unbounded`` and ``acl_unbounded``: visibility, error report and placement fail at
       steps 13 and 14

Before the error report and placement assertions were added, ``acl_prove`` passed at depth 21
with the first fault in place.

``make formal-unbounded`` runs both builds with chains of up to three moves, outside ``make ci``
(tasks ``cover_3``, ``unbounded_3``, ``acl_cover_3`` and ``acl_unbounded_3``). The host build uses a
2-bit entry there, which still leaves zero, the watched entry and two other values, because with
the 3-bit entry abc pdr was stopped after 15 minutes on a shared core, at frame 47. The covers
finish the longest chain at step 25 (host) and 26 (ACL). On the tree of ``3f32e44``, abc pdr
proved every assertion in 294 seconds of CPU time for the host build and 68 seconds for the ACL
build, and the target took 6 minutes. Both faults above were also applied to these tasks.
``unbounded_3`` fails on the read fault at step 13, and ``acl_unbounded_3`` fails on the write
fault at step 14. With four slots and four buckets per table, abc pdr had not closed after four
minutes, and the SMT bounded run took over a minute a step beyond step 17.

In simulation, ``apl_mover_visible_chk`` is bound to every mover instance and checks the same
rules as concurrent SVA during the unit and top-level tests. It shadows each chain position from
the words that the mover reads and writes, counts a position as unknown while a write to it is
open or a stage waits for its commit, and asserts on every busy cycle that each entry it has read
from the chain is in its old slot or its new one. When the chain ends, it asserts the error report
and the placement of every entry it has read. The ACL engine unit test answers a move's slot write
as uncorrectable in ``acl_move_write_error``, where it breaks another slot of the free end's word
after the mover has read it. With the first fault above, that test fails on the error report
assertion, and also on the placement assertion when the error report assertion is taken out of a
copy of the checker. With the second fault, the test fails in ``acl_move_read_error`` on the error
report assertion.

Synthesis and timing
--------------------

``make synth-units`` synthesizes each unit of the lookup pipeline and of the command side as its
own top, with the parameters of the 1/16-scale build. The largest table bank (node bank 5) is
also run with the default build's depth. The units, their instances in ``apl_top`` and their
builds are listed in ``syn/units.txt``. Yosys elaborates each build once through its slang front
end with one module per instance and saves the result under ``build/synth``. Every unit is then
flattened, the fakeram macros stay black boxes from their Liberty files, and ABC maps the logic
to the ASAP7 RVT cells of the slow corner (SS) with the clock period as delay target. ABC is given a
driving cell and an output load and buffers the high-fanout nets inside the logic. The cells
that the platform keeps out of use (fractional drive strengths, scan flops and clock gates) are
left out. Three units run at once under ``nice`` (``UNIT_JOBS``), and each tool run is stopped
after 90 minutes (``UNIT_TIMEOUT``). You need ``FLOW_HOME`` to point at the OpenROAD flow scripts for the
platform files.

OpenROAD then reads the netlist with the platform's LEF and Liberty files and buffers every net
with a fanout over 16 (``repair_design -pre_placement``). This matters for the nets that reach
many macro pins, such as the enable and address of a 128-macro bank, which ABC does not see as
loads. It then sizes and buffers failing paths (``repair_timing``), as the module runs of ``make
synth`` and the layout flow do. Its timer times every unit at 360 MHz with ideal clocks and
without wire load, each port against its share of the period outside the unit, given in
:doc:`implementation` (section Port delays). Inputs are driven by a ``BUFx2`` cell, and every
output carries 2 fF. Paths from ``rst_n`` are not timed, because the reset tree is built at
placement.

For each unit the target prints the cell count after Yosys (before OpenROAD adds buffers), the flop
count and the worst setup slack with the start and end of its path and its logic levels. It marks a
unit over 40,000 cells, the size that ``make pnr`` lays out at once. It fails when a checkpoint, a
report or its slack line is missing or cannot be parsed, when a run times out, when a slack is
negative, and when the Yosys log of a unit shows a net driven both by logic and by an undefined
constant (a driver-driver conflict with ``1'x``). One unit can be run alone, for example ``make
synth-unit-walk_stage_6``, once its build's checkpoint exists. Netlists, logs and reports are
written to ``build/synth``.

A row of ``syn/units.txt`` gives the unit name, its build, its module and its instance path below
``apl_top`` (a dot for ``apl_top`` itself), followed by optional ``key=value`` fields:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``registered=<prefix>,...``
     - Inputs, by name prefix, that the neighbouring unit drives straight from a flop
   * - ``parts=<instance>,...``
     - Sub-instances that are laid out as units of their own. They are left as black boxes in
       this unit's run, paths through them are not timed, and the summary names them. In
       ``make pnr`` the unit is laid out without them, and the part pins that its logic uses
       become its ports.

Any other key, or a field that is given twice, stops the run.

``make synth`` synthesizes and times the whole 1/16-scale build and then the default build, and
``make synth-small`` does the same for the small build, whose netlist the gate-level checks use.
Every instance has a module of its own in the checkpoint, so each module is synthesized once. The
modules down to the second level below ``apl_top`` (``u_walk``, ``u_walk.gen_stage[3].u_stage``)
and the module of every unit in ``syn/units.txt`` keep their boundaries, and the modules below
them are flattened into them. ABC maps each kept module with its plain delay-driven mapper and no
buffering, with the other kept modules as black boxes.

OpenROAD then buffers and sizes each kept module before the chip is linked. It reads the module
netlist with a pin-only Liberty and LEF view of each kept child, constrains the ports with the
same shares as the unit runs (``apl_top`` takes ``syn/constraints.sdc``), buffers every net with
a fanout over 16 (``repair_design``) and sizes or buffers the paths that miss their share
(``repair_timing -setup``) with the platform's wire RC. Constant nets are first driven from
tie cells, so that the written netlist has no undriven constant. Paths into and out of a child are left
to the linked chip, because the child view has no timing arcs. The run writes the buffered
netlist and the module's own pin view for its parent, so a module starts only when its kept
children are done. Three module runs go at once under ``nice`` (``SYNTH_JOBS``), each tool run
stopped after 60 minutes (``SYNTH_TIMEOUT``).

OpenSTA links the buffered module netlists into the whole chip with the ASAP7 slow-corner and
fakeram Liberty files and times it at 2,777 ps with ``syn/constraints.sdc``, which leaves 555 ps
(20%) outside the chip on every top port. Paths from ``rst_n`` are not timed, as in the unit runs.
A path that crosses a unit port is timed here as a whole, from flop to flop. The linked netlist is
written to ``build/synth/<build>.v``. With ``SYNTH_STA_VIEW=models`` every module run also writes
its timing model (``write_timing_model``), and the chip is timed from the top netlist over the
models of its children, for a build whose linked netlist does not fit in memory. ``make synth-sta-scale16`` repeats the timing alone from the module netlists.

The target prints the cells and flops of every unit and of the chip after buffering, the number
of failing endpoints, the worst paths, one per endpoint (at least 10, up to 200 while paths
fail), the worst write-data path into each fakeram macro, and the worst endpoint slack of every
unit. Each path is listed with its slack, its logic levels, whether it stays inside one unit or
crosses unit ports, and the units it passes through from start to end. The target fails when a
module run fails or times out, a module log shows a net driven both by logic and by ``1'x``, a
netlist or report section is missing, a report line cannot be parsed, or the worst slack is
negative.

The figures of these runs, the layout of the 1/16-scale build and the gate-level checks of the
linked netlist are given in :doc:`implementation`.

Not run
-------

The following checks are planned, or run only outside ``make ci`` without a result, so nothing in
this document rests on them:

* A fragmentation pattern that leaves every ECMP group alone in its own pool block. Commands
  cannot build it, so ``top/test_top_pool.py`` leaves four groups alone, the most that 16 group
  IDs allow.
* ``make netlist-sim`` and ``make netlist-reset`` on the 1/16-scale netlist. Both have run on the
  small netlist only (see :doc:`implementation`).
* ``make capacity`` and ``make capacity-full`` with the long-prefix share of the data-center mix.
  The figures under Capacity at 1/16 scale and Full-size capacity come from trees before the
  long-prefix extension, whose mix had no long prefixes.
