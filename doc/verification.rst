Antipolo-LPM verification
=========================

The block is verified in simulation with cocotb 2.1 and pyuvm on Verilator, against one
transaction-level reference model written from :doc:`interface` and :doc:`architecture`. Every test
runs on fixed seeds, starts from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``), has the bound checker modules of ``dv/sva`` compiled in with
``--assert``, and stops on a cycle watchdog rather than hanging. Expected values come from the
reference model or from an independent Python implementation, never from the design. You run the
whole suite with ``make test`` and everything that CI runs with ``make ci``.

Reference model and environment
-------------------------------

``dv/model/apl_model.py`` keeps a route dictionary per VRF and family searched by descending prefix
length, the next-hop table, the ECMP groups as resilient bucket maps with the reassignment rule of
the specification, a linear priority scan of ACL rules, the miss and default ACL actions, and the
outcome precedence. It records a version at every completed command. ``dv/model/host_table.py``
places /128 routes in the two ways and the stash by the rule placement procedure and the host
hashes, so the tests predict TABLE_FULL and every stored bucket and stash word that an audit reads.
The model shares nothing with the trie: ``dv/model/trie_image.py`` builds table images only as
stimulus for the lookup tests that load tables by backdoor.

``dv/env`` holds the pyuvm components: the request driver on ``s_axis_req`` (random gaps at a set
offered load, 83% by default, and bursts), the result consumer on ``m_axis_res`` with random
backpressure, the AXI4 and AXI4-Lite agents, a monitor and the scoreboard. The scoreboard checks
that every result equals the model at some version between the last completion before its request
and the first completion after its result, that in-order results never go back in version, that no
lookup is lost or duplicated, that ``s_axis_req_tready`` follows the ready rule of the
specification once init is done, and that the latency is 41 cycles whenever the output is idle.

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
     - FIFO and skid buffer under random valid and ready, popcount and priority encoder
   * - ``unit/bank/test_table_bank.py``
     - init sweep, port arbitration at 83% lookup load, commit timing, ECC at every bit, scrub
       and its write-back rule, error injection and its races
   * - ``unit/bank/test_inject_tree.py``
     - injection fan-out by table id, unowned targets skipped at once
   * - ``unit/front/test_front_*.py``
     - credits under random backpressure, range matcher against a Python model including
       unsorted and invalid boundaries and a swap under traffic, token slots and epoch counters,
       reset and init
   * - ``unit/walk/test_walk_stage.py``
     - one walk stage against a Python model of the table step, five stage and build variants
   * - ``unit/walk/test_walk.py``
     - root stage, 14 stages and real banks against a longest-prefix search, exact cycle 30 for
       both families, ECC stops, commits under traffic, maintenance round trips, reset
   * - ``unit/result/test_result_stage.py``
     - every outcome of the precedence, ECMP buckets of 64 and 256, ECC in each table, commits
       of each table, backpressure and reset
   * - ``unit/ctrl/test_ctrl_*.py``
     - command and completion windows, queue full, dispatch checks, absent engines, commit order
       across engines, holds on a full completion queue and on the epoch, fence, registers,
       interrupts, error log, an access in the first cycle after reset
   * - ``unit/alloc/test_*.py``
     - buddy split and merge, reserve, Pending and Full, bounded latency, uncorrectable bitmap
       words, epoch unit release rule with an empty epoch, full deferred-free queue
   * - ``unit/route/test_route_engine.py``
     - the route engine's own testbench: banks, allocators and sequencer modelled in Python with
       random free slots, an independent walk of the table image after every command, one commit
       per command, block ownership, TABLE_FULL changing nothing, free counts back at reset
       values, busy banks at commit time, audits, and the rate per command. Two deletes at a full
       node bank each take the reserve and restore it: two commits at one word, the rewrite only
       after the lookups ahead of the first token have left, the old block's unused half given
       back, and the reserve whole before the next command
   * - ``unit/ecmp/test_ecmp_*.py``
     - next-hop writes, group and member commands against the model's bucket maps, pool full,
       reserve, audits, reset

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
       ACL registers, NOP, FENCE and unknown commands, reset in mid-traffic
   * - ``top/test_top_routes.py``
     - routes, next hops and groups written through commands under traffic with backpressure,
       the /0 default route, shared nodes, replace and insert/delete bursts faster than epochs
       drain, the cross-engine pairs, a full table with an insert right after a delete, free
       counts after everything is deleted and a FENCE, the route-change rate, and (selected with
       ``-m capacity``) the 1/16-scale capacity run on the generated mix in
       ``dv/tests/cases/dc_prefix_mix.py``
   * - ``top/test_top_host.py``
     - /128 routes over covering /64 and /0 routes under traffic, deletes that re-expose the
       covering route, host routes to every next-hop and group outcome, the statuses of /128
       commands and of /65 to /127, replace and insert/delete bursts on one /128, a fill of the ways
       whose first stash placement follows a chain that ran past its bound of 8 moves, the stash
       filled and TABLE_FULL changing nothing, every lane of both ways and the stash audited against
       the placement, a double-bit error injected in a way bucket (trap results, the logged address,
       ECC_ERROR for an insert that reads it, audit repair, then NOT_REPAIRED), free counts after
       everything is deleted and a FENCE
   * - ``top/test_top_corner.py``
     - a stage-3 node broken by ``ECC_INJECT`` while commits run under traffic (trap results, the
       logged address, ECC_ERROR for every change that reads the node and OK for the others, an
       audit write with the word read before, the refused changes added again), an audit repair
       queued behind the insert that reuses a corrupted free word (NOT_REPAIRED, the node stays),
       six deletes in a row at a full small build that each need the allocator reserve, and resets
       with commands and lookups in flight followed by a descriptor push and a register read
       accepted in cycle 0

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn with ``shuf`` across the units, each a
deliberate test bug planted only in a copy under ``build/mutants``. ``make mutants`` runs each
against its named test. Only a failing test or the cycle watchdog counts as a kill. One row is
waived as equivalent, with its reason in the table.

Planned tests
-------------

These tests cover rules that the specification states for units that are not built yet, or cases
that need more than the units built so far:

* ACL rule delete that finds another rule ID in the slot after an audit write cleared a corrupted
  bucket: the delete must leave the slot alone and release only the rule-table entry and the ID.
* Delete and re-insert of one rule ID with another action, back to back under traffic matching
  the old rule.
* ACL two-move cuckoo chain with the bank of the new copy kept busy (make-before-break).
* Host-table capacity at 1/16 scale with the /128 share of the generated mix.
* Coverage (90% of lines and branches with the test plan's cover points) and the formal proofs of
  reclamation safety, make-before-break visibility and bucket-only ECMP updates.
