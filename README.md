# Antipolo-LPM

Antipolo-LPM is a route and ACL lookup engine in SystemVerilog. It answers one lookup per cycle at a
fixed latency of 41 cycles, with a tree-bitmap route walk per VRF, hashed ACL groups with an
overflow array, an IPv6 host table read beside the walk, ECMP groups with resilient buckets and a
next-hop table, while commands rewrite the tables without dropping, stalling or wrongly answering
a lookup. The target is 360 MHz on ASAP7.

```
 s_axis_req ─► front end ─► root stage ─► walk stages 1..14 ─► result stage ─► output FIFO ─► m_axis_res
  (AXI4-S)     credits,     root block,    one node bank       result table,    credits back
               epoch,       short-A/B      per stage           ECMP, next hop,
               range match                                     merge
                   │                                              ▲   ▲
                   ├─► host table (two ways + stash) ─────────────┘   │
                   └─► ACL key ─► ACL groups + overflow ─► priority ─► rule table

 s_axi (AXI4) ─► command queue ─► dispatcher ─► route engine ─┐   allocators, epoch unit
 s_axil ───────► registers, error log, irq       ECMP manager ─┼─► commit sequencer ─► token into
                                                 ACL engine ───┘   completion queue     the pipeline
```

The specification is in `doc/`: the architecture (units, pipeline, tables, trie layout, rule
placement, commit and epoch rules), the interface (ports, request and result layouts, commands,
registers, ordering), the ordering protocol models (the Murphi models), the design review (plan
review findings and the tests that cover them) and the verification plan. The implementation
document holds the synthesis, whole-chip timing, layout and netlist check results. Software sees
the block through `sw/apl_regs.h`.

## Features

- One lookup per cycle, 41 cycles from request handshake to result for both families, results in
  request order. Credit-based intake against a 64-entry output FIFO, so output backpressure stops
  intake and never loses a lookup. A result's credit comes back in the cycle it leaves, so
  `s_axis_req_tready` is high in every cycle after init in which `m_axis_res_tready` is high.
- Per-VRF route trie: a 256-entry root block on the first 8 address bits, short nodes for /0 to
  /7, and 14 stride-4 stages (one node bank each) with popcount addressing. IPv4 uses stages 1 to
  6 and passes 7 to 14 without reading them. IPv6 goes to /64.
- ACL lookup: a 320-bit key with two 64-entry port range matchers after the range-addressable
  table of the CLNS memory-reduction paper (Section III.A), 2 to 8 hash groups of two bucket tables
  of four ternary slots, compared in the cycle after the read, a flop overflow array compared in
  parallel, priority resolution over six cycles and the rule-table read for the action (permit,
  deny, redirect, trap, policer and counter indices).
- IPv6 host table: two ways of four-entry buckets indexed by CRC-32 and CRC-32C of VRF and
  address, and an 8-entry flop stash, read beside the walk. A hit overrides the walk and skips the
  result table. /128 routes go in through the route command path by bounded cuckoo insertion (at
  most 8 moves, each make-before-break, planned by reads before any write) with stash fallback,
  and are replaced and deleted in place. An insert that fits nowhere completes with TABLE_FULL and
  changes nothing.
- Result stage with the result table, ECMP groups of 64 or 256 buckets selected by the flow hash,
  the next-hop table and the outcome merge with its order of precedence.
- Every table RAM behind a SECDED table bank with a fixed-timing lookup slot, a maintenance port
  served only in free slots, a staged commit written by the commit token, an init sweep, a
  scrubber that corrects the stored code word in place, and error injection, all through one
  code-word register per bank. The ACL bucket tables take maintenance one rule slot at a time
  (read-modify-write inside the bank, SECDED lanes aligned to the slots). Arrays over 4,096 bits
  map to ASAP7 fakeram macros.
- Route engine (insert, replace, delete, audits) that rebuilds the changed path copy-on-write into
  fresh arrays and commits with one word, and restores the allocator reserve after a delete that
  took it. It hands /128 routes and host-table audits to the host update unit. ECMP manager
  (next-hop write, group create and delete, member add, remove and swap by the resilient
  reassignment rule over a member list sorted in register files, audits). ACL engine (rule insert
  with bounded make-before-break cuckoo moves through the cuckoo mover it shares with the host
  update unit, one rule slot per bucket access, and overflow fallback, where an insert stopped by an
  uncorrectable word after a move clears the copy that the move left behind, rule delete with
  deferred release of the rule ID, group pattern, range write and swap, audits of every ACL table).
- Buddy allocators on hierarchical free bitmaps, the epoch stamp and per-epoch counters, the
  deferred-free queue, and a commit sequencer that grants commits in command queue order and
  injects each commit as a token in an idle entry slot.
- AXI4 command and completion windows, AXI4-Lite registers (identification, build parameters,
  status, queues, interrupt, ECC counters and error log, free counts, ACL use counts, epoch state,
  miss and default ACL actions, scrub rate, error injection), level interrupt.

## Builds

| Build | File list | Use |
|---|---|---|
| default | `rtl/apl_default.f` | shipped build (256 VRFs, 256K results, 64K next hops, 4K groups, 8 ACL groups) |
| 1/16 scale | `rtl/apl_scale16.f` | every depth divided by 16; the build for `make pnr` |
| small | `rtl/apl_small.f` | tests (2 VRFs, 64-node banks, 2 ACL groups) |
| min | `rtl/apl_min.f` | low end of the ranges: 1 VRF, 32-node banks, 2 ACL groups, 64 ECMP buckets |
| max | `rtl/apl_max.f` | high end of the ranges: 1,024 VRFs, 8 ACL groups, 256 ECMP buckets |

You set a build parameter with a define that overrides the preset (`APL_VRF_COUNT`,
`APL_NODE_DEPTH` or `APL_NODE_DEPTH_1` to `_14`, `APL_ACL_GROUPS`, `APL_ECMP_MAX_BUCKETS` and the
other depths listed in the architecture's Build parameters section). The node bank depths of the
default and 1/16-scale builds are set from the data-center prefix mix (architecture, Node bank
sizing). `rtl/apl_macros.f` holds the simulation models of the ASAP7 fakeram macros, which
synthesis takes as black boxes.

## Running the checks

The test command is `make ci`, which `.ci/run` calls after installing the pinned Python packages
(`requirements.txt`) and ccache. It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the five builds, and a Verible format check |
| `make formal` | SymbiYosys at small sizes: reclamation safety, bucket-only ECMP member commands and make-before-break visibility of the cuckoo mover, bounded and unbounded |
| `make elab` | Yosys (`read_slang`) reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | every cocotb unit and top-level test under `dv/tests` on Verilator, fixed seeds, bound checkers on, the 1/16-scale top-level tests included (`make test-scale16` runs those alone). Tests marked `long`, `capacity` or `netlist` are skipped |
| `make coverage` | line and branch coverage of `rtl/` over the `make test` runs with the exclusions of `doc/coverage_waivers.txt`, and every cover point of the test plan. `make coverage-check` then fails below 90% of lines or of branches |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy and runs the test that the row names |

The verification plan describes how each of them runs and fails (sections Coverage, Mutants and
Formal proofs). These run outside `make ci`:

| Target | What it does | Why it is outside CI |
|---|---|---|
| `make capacity` | the 1/16-scale capacity run on the generated data-center mix, then route, rule and group changes under lookups at full occupancy | about 22 minutes with the model build (14 minutes of simulation) |
| `make formal-unbounded` | the unbounded make-before-break proofs of both builds of the cuckoo mover with chains of three moves, and their covers | 6 minutes of CPU time, 5 of them in the host proof |
| `make mutants-equivalent` | the eqy proof that mutant m010 is equivalent at the result stage of the small build | 36 minutes and 1,058 seconds of CPU time on one shared core, tree `e2e6a17` |
| `make capacity-full` | the full-size capacity run on the default build: the data-center mix over all 256 VRFs, the 8K-rule set and 4K ECMP groups inserted together, a lookup sample checked, then everything deleted | about 2 hours 52 minutes of simulation on one core |
| `make synth-units` | each layout unit synthesized alone at 1/16 scale and timed at 360 MHz against its port budget | about an hour with three units at a time |
| `make synth`, `make synth-small` | the whole 1/16-scale and default builds, or the small build, synthesized module by module and timed as one chip | 65 minutes for the module runs of the default build three at a time |
| `make pnr` | the stock OpenROAD flow from synthesis to routing on each layout unit at 1/16 scale | 14 to 18 minutes for a walk stage on two cores |
| `make netlist` | the route churn test and a reset from unknown state on the synthesized small netlist | gate-level simulation, run after `make synth-small` |
| `make model`, `make model-bugs` | the Murphi ordering models (`dv/murphi/`, needs the `rumur` package), and copies of each with one or two of its rules broken, each of which must give a counterexample | model checking, run when the protocol changes |
| `pytest -m long dv/tests/top/test_top_builds.py` | the top-level build test on the max build and on the small build with 1,024 VRFs | the init sweep of a 1,024-VRF build alone is 524,288 cycles |
| `pytest -m long dv/tests/top/test_top_default.py` | the top-level test on the default build | about 12 CPU-minutes of model build and 9 minutes of run (Measured results), of which the init sweep is 262,144 cycles |

## Synthesis and layout

Each layout unit of `syn/units.txt` is synthesized alone at 1/16 scale and timed against a budget
for its ports, and the whole chip is synthesized module by module and timed flop to flop. The
1/16-scale build is laid out unit by unit, and a unit passes when every net is routed with no DRC
violation and no negative setup or hold slack at the slow and fast corners. The implementation
document gives the figures of every unit, the port budgets, the layout results with the tree of
each run, and the netlist checks.

| Run | Status | Key figure | Target |
|---|---|---|---|
| Layout units alone, 1/16 scale, RTL of `7168429`, the front end and result stage on `dba0fa0` | every unit run under 40,000 cells and meeting 360 MHz at the slow corner. `acl_engine_ports`, `acl_engine_sequencer` and `control` have changed since | worst setup slack +100.8 ps in walk stage 8, to an output budgeted at 30% of the period, the least margin; the result stage +188.9 ps on the credit bypass arc against its 250 ps budget | `make synth-units` |
| Whole chip, 1/16-scale build, RTL of `37197eb` (with the credit bypass), and default build, RTL of `39d2ce0` | 0 failing endpoints at the slow corner | worst setup slack +632.4 ps (1/16 scale, credit bypass +1,537.9 ps) and +448.9 ps (default, not run again with the credit bypass) | `make synth` |
| Whole chip, small build, RTL of `68a12f3` (credit return without `rst_n`) | 0 failing endpoints at the slow corner | worst setup slack +706.2 ps, credit bypass +1,551.9 ps | `make synth-small` |
| Layout, 1/16 scale | 26 of the 37 layout units of `syn/pnr/units.txt` pass, and the others are listed under Known issues | `node_bank_5` misses hold | `make pnr` |
| Linked small-build netlist, tree `9692289` | the route churn test and the reset from unknown state to the first results pass | 8,908 lookups checked against the model, 0 mismatches, 0 cycles of `s_axis_req_tready` low while `m_axis_res_tready` is high; every control output known from the last reset cycle to cycle 1,084, request port open in cycle 1,025, three results as the model gives them | `make netlist-sim`, `make netlist-reset` |

## Measured results

Each figure is printed by the named test, which `make test` runs on the small build unless stated.
Targets are the requirements' figures.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Lookup latency, request handshake to result | at most 64 cycles, equal for both families | 41 cycles for IPv4 and IPv6 on every result taken with the output idle | `dv/tests/top/test_top_lookup.py` (random traffic, tree `a89a319`) |
| Lookups lost at 83% offered load with random output backpressure | 0 | 0 of 24,000 (small) and 0 of 12,000 (1/16 scale) | `dv/tests/top/test_top_lookup.py` (tree `b7e00ad`) |
| Cycles with `s_axis_req_tready` low while `m_axis_res_tready` is high | 0 | 0 in every phase, with random and heavy output backpressure as well as with the output held ready (24,000 lookups small, 12,000 at 1/16 scale), and 0 in every top-level churn test with backpressure (routes, rules, /128 routes, mixed commands, AXI handshakes) | `dv/tests/top/test_top_lookup.py` and the churn tests (tree `b7e00ad`), and `apl_flow_chk` on every top-level test |
| Requests taken on output pulses after intake stopped with all 64 credits taken, a request offered in every cycle | one in every cycle the output is ready | 200 of 200 one-cycle pulses, 400 of 400 two-cycle pulse cycles and 1,005 of 1,005 ready cycles with random gaps, at both builds; 1,706 lookups, 0 lost, 0 mismatches, latency 41 cycles afterwards. The same test on the RTL before the credit bypass took 39, 35 and 502 | `dv/tests/top/test_top_backpressure.py` (tree `b7e00ad`) |
| The same two figures with route updates running, 1/16 scale | 0 and 0 | 0 lost of 18,079 results, 0 cycles, requests accepted in 81.1% of cycles | `dv/tests/top/test_top_routes.py` (`test_top_routes_scale16`, tree `a89a319`) |
| The same with 1,200 ACL rule commands (1,088 changes) and route changes running, output ready 70% of cycles | 0 and 0 | 0 lost of 60,991, 0 mismatches, no result outside its version window | `dv/tests/top/test_top_acl.py` (`test_top_acl_churn_small`, tree `a89a319`) |
| Cycles with a request offered over the measured window of each churn and rate test | at least 297.6 / 360 (82.67%) | route changes 83.01% of 17,980 cycles (1/16 scale), rule changes 82.99% of 28,620, mixed commands 83.00% of 24,086 with the output held ready and 85.65% of 22,812 with backpressure (1/16 scale), route churn 88.10% of 10,588 (small) and 88.12% of 10,759 (1/16 scale), rule churn 85.61% of 80,246, /128 churn 87.66% of 34,592. With backpressure a stalled request counts as offered. The request driver holds its share within 8 cycles of 83%, so a window of 5,000 cycles offers at least 82.8% | the rate and churn tests of `dv/tests/top/test_top_routes.py`, `test_top_acl.py`, `test_top_mixed.py` and `test_top_host.py`, tree `17b4a93` |
| Route changes at 83% load, 1/16 scale, 200 IPv4 changes with up to 16 queued | at least 1 per 1,800 cycles | 22.96 per 1,800 cycles; one at a time, push to completion mean 77, max 108 cycles | `dv/tests/top/test_top_routes.py` (`test_top_routes_scale16`, tree `a89a319`) |
| Route change, command to completion, 17% of bank cycles free | at most 1,800 cycles per change | mean 105, max 215 cycles (400 IPv4 changes) | `dv/tests/unit/route/test_route_engine.py` (rate, tree `a89a319`) |
| All 64 range entries of both port fields at 83% load with the output held ready, then range writes and swaps under the same lookups | every result equal to the model at a version inside its window, 0 lost | Fill layouts: 64 of 64 source regions (and port 0, below the lowest boundary) and 63 of 63 destination regions hit (the 64th entry is shadowed by its equal neighbour), every boundary hit at b - 1, b and b + 1 (179 and 170 ports). Rewrites: 481 versions with 16 swaps and 4 refused range commands, 574 results whose window held a swap, 175 of which differ between the old and new tables. 93,076 lookups, 0 lost, 0 mismatches, requests accepted in 82.5% of cycles, 134 s CPU for the run | `dv/tests/top/test_top_ranges.py` (`test_top_ranges_small`, tree `a89a319`, run alone with `python3 -m pytest` and `APL_COVERAGE` unset) |
| ACL rule changes at 83% load with route changes running | at least 1 per 18,000 cycles | 184 per 18,000 cycles (300 changes in 29,342 cycles); push to completion mean 617, max 901 cycles with up to 8 queued; 0 cycles of `s_axis_req_tready` low while the output is ready | `dv/tests/top/test_top_acl.py` (`test_top_acl_small`, rate, tree `a89a319`) |
| Route and rule changes at 83% load with ECMP member commands in the same queue, 1/16 scale (blocks of 20 IPv4 route changes, 5 rule changes and one member add, swap or remove on a 256-bucket group, up to 16 queued, 8 blocks per run) | at least 1 route change per 1,800 cycles and 1 rule change per 18,000 cycles, 0 lost, 0 cycles of `s_axis_req_tready` low while the output is ready | Output ready 70% of cycles: 12.52 route changes per 1,800 cycles and 31.3 rule changes per 18,000 cycles (160 and 40 in 23,000 cycles). Output held ready: 11.99 and 30.0 (160 and 40 in 24,028 cycles) with `s_axis_req_tready` never low. Command to completion at most 2,621 cycles for a route change and 2,673 for a member command, and at most 1,721 cycles between two route change completions. 0 lost of 41,185 results, all within their version window, 3,733 of them from the 256-bucket groups | `dv/tests/top/test_top_mixed.py` (`test_top_mixed_scale16`, tree `a89a319`) |
| ACL rule change, command to completion, 83% lookup load, one at a time | none stated | mean 74, max 192 cycles (160 changes, one rule slot per bucket access) | `dv/tests/unit/acl_engine/test_acl_engine.py` (`acl_change_rate`, tree `a89a319`) |
| 400 random /128 inserts, replaces and deletes mixed with route changes, 83% offered load, output backpressure | 0 lost | 0 lost of 29,820, 0 mismatches; chains of up to 4 moves, stash peak 3 | `dv/tests/top/test_top_host.py` (`test_top_host_churn_small`, tree `a89a319`) |
| 48 /128 replaces, inserts and deletes back to back under traffic | none stated | push to completion mean 667, max 925 cycles | `dv/tests/top/test_top_host.py` (`test_top_host_small`, precedence, tree `a89a319`) |
| /128 fill of the small build's host table | a failed chain changes nothing, then the stash, then TABLE_FULL changing nothing | 129 routes in (chains of 0 to 7 moves, stash full), 4 TABLE_FULL inserts with every way and stash lane unchanged | `dv/tests/top/test_top_host.py` (`test_top_host_small`, chain, tree `a89a319`) |
| ECMP member add, random mix of 64- and 256-bucket groups, 17% free cycles, 1/16 scale | none stated; each member command is checked against its bound in the interface specification | command to completion mean 1,246, max 2,347 cycles (36 adds) | `dv/tests/unit/ecmp/test_ecmp_groups.py` (`test_group_random` on the scale16 build, tree `a89a319`) |
| ECMP member remove at the pool reserve, 83% load, lookups aimed at the group | the old block rewritten at least 2 cycles after the first descriptor commit | first rewrite 4 to 13 cycles after it in 10 removes (6 with the scrubber off, 4 with `SCRUB_INTERVAL` 1, the sweep inside the old block during 3 of them), 0 mismatches, every pool word audited equal to the model | `dv/tests/top/test_top_ecmp.py` (tree `a89a319`) |
| Double-bit error in a cuckoo chain's free end between the plan and the first move | ECC_ERROR, nothing written, logged | ACL chains of 0, 1, 6 and 8 moves and /128 chains of 1, 3 and 8 moves (8 is the bound; the 8-move chains on buckets laid out by `dv/tests/cases/cuckoo_chain.py`): ECC_ERROR, no bucket written, the maintenance log entry, 0 mismatches, the insert OK after a repair | `dv/tests/top/test_top_acl.py` (`test_top_acl_free_end_small`, `test_top_acl_free_end_longest_small`), `dv/tests/top/test_top_host.py` (`test_top_host_free_end_small`, `test_top_host_free_end_longest_small`), tree `a89a319` |
| Interrupt output for each of the six `IRQ_STATUS` sources at 83% load | level interrupt of the enabled sources | every source sets its bit with `irq` low while its enable is clear; with its enable set, `irq` is high within two cycles of the status read, stays high until the bit is cleared and falls within two cycles. A completion in the cycle an `IRQ_STATUS` clear is applied sets the bit again, and one posted one or two cycles earlier is cleared | `dv/tests/top/test_top_irq.py` (`test_top_irq_clear_race_small` for the clear, tree `a89a319`) |
| Scrub correction of single-bit errors at `SCRUB_INTERVAL` 16, 83% load | corrected in place, counted, no log entry | 9 words in 9 tables (node banks 10 and 14, root bank, result table, group descriptor, bucket pool, next hop, two ACL bucket tables) written back with their clean code within 1.5 times a bank pass; `ECC_SINGLE_COUNT` 9; a double-bit word never written, logged once with source scrub; every lane audited clean afterwards, 0 mismatches | `dv/tests/top/test_top_scrub.py` (`ScrubCorrectionTest`, tree `d06ae25`) |
| ECMP pool after 64-bucket fragmentation (design review finding 6), 16 groups | every group at 256 buckets without TABLE_FULL | four 64-bucket groups left alone in their blocks, then every group at 256 buckets and a member command on each: every command OK, 8 blocks free, 35,799 lookups, 0 mismatches | `dv/tests/top/test_top_pool.py` (`small_groups8` build, tree `a89a319`) |
| Double-bit error in a stage-3 node while commits run at 83% load | trap result, logged address, repair by audit write | 5,083 lookups checked, 0 lost, 0 mismatches | `dv/tests/top/test_top_corner.py` (node error during commits, tree `a89a319`) |
| Scrub correction deferred by a staged word in node bank 10, `SCRUB_INTERVAL` 2, IPv4 lookups at 83% load | corrected after the commit, counted, no log entry; dropped when scrubbing is turned off | `ECC_SINGLE_COUNT` 1 and the sweep address held on the word for six bank passes while the insert waited behind a full completion queue, the word rewritten clean after the insert's commit, count 2, log empty; with `SCRUB_INTERVAL` written 0 during the deferral the word kept its error past the commit and was corrected in the next pass once scrubbing resumed; 18,733 lookups, 0 mismatches | `dv/tests/top/test_top_scrub.py` (`test_top_scrub_deferred_small`, tree `a89a319`) |
| Default build at the top level, one core (`taskset`), tree `a89a319` | none stated | model build 723 s CPU (846 s wall beside other runs on the same core), peak 1.08 GB over the build and the run with one compile job at a time (the cocotb runner starts four by default); run 521 s wall, 383 s CPU, of which the init sweep is 262,144 cycles; 389 route inserts of both families in 32,907 cycles, 128 overflow entries filled and the 129th rule refused with TABLE_FULL, 68,493 lookups checked, 0 mismatches, free counts back at their reset values | `pytest -m long dv/tests/top/test_top_default.py` |
| Max build and the small build with 1,024 VRFs at the top level, one core (`taskset`), tree `68a12f3` | none stated | both pass: 524,288 init cycles each (first request ready in cycle 524,289), routes in the first and last VRF, a group of the largest size, replaces and deletes; `small_vrf1024` 7,340 lookups and `max` 7,524, 0 lost, 0 mismatches, latency 41 cycles for both families with the output idle, 0 cycles of `s_axis_req_tready` low while the output is ready. 941 s wall for both, of which the model builds took 243 s and 370 s and the runs 140 s and 188 s | `pytest -m long dv/tests/top/test_top_builds.py` |
| Mutants killed | 30 rows or more, at most two waived | 49 rows, 48 killed and 1 waived (m010, proved equivalent by `make mutants-equivalent`), tree `722a683`, 704 s on 2 cores in `make ci`. The rows m053 and m054 drop the credit bypass and count a leaving credit twice, and the output pulse test kills both | `make mutants` (in `make ci`) |
| Capacity at 1/16 scale, generated data-center mix (`dv/tests/cases/dc_prefix_mix.py`) with its /128 share | 8K IPv4 and 2K IPv6 prefixes | all 8,192 IPv4 and 2,048 IPv6 prefixes in (612 of the IPv6 prefixes are /128 routes in the host table, 612 of 1,024 way slots, stash unused), no TABLE_FULL, 3,000 lookups of them checked; fullest banks: node bank 5 at 67%, result table at 62%, node bank 4 at 48% | `make capacity` (tree `6ee097b`) |
| Lookups under changes at full occupancy, 1/16 scale: the capacity fill, every ECMP group and rule ID in use, the trie topped up with a second mix to its first TABLE_FULL (node bank 4, 16-node arrays), the host table to the model's first TABLE_FULL and the overflow array to its 8 entries, then 100 rounds of route, /128, rule and member changes at 83% offered load with the output ready 70% of cycles | 0 lost, every result equal to the model at a version inside its window, 0 cycles of `s_axis_req_tready` low while `m_axis_res_tready` is high; an insert where the table is full ends in TABLE_FULL and changes nothing | 180,852 lookups checked in 258,314 cycles (requests accepted in 70.0% of cycles), 0 lost, 0 mismatches, 178,963 results with a change inside their window (6,187 of them with different expected results across it), 0 cycles of `s_axis_req_tready` low while the output is ready. 500 replaces and 600 deletes (100 of each on /128 routes), 749 trie inserts (497 OK, 252 TABLE_FULL, each shown by the free counts) and 115 /128 inserts (100 OK, 15 TABLE_FULL as the model decided), 100 rule deletes and 101 rule inserts (1 TABLE_FULL), 34 member adds, removes and swaps. 18 inserts made where the table was full (8 trie, 8 /128, 2 rules) all TABLE_FULL with the free and ACL use counts unchanged. Node bank 4 at 91.3% before and 98.4% after, 47 of 96 free counts changed, 3 of 8,784 IPv4 routes not put back for lack of room. Run 864 s on one core after a 446 s model build (534 s before the phase was added). With the bounded request driver (tree `2f39595`) the run passes again with 180,215 lookups checked in 257,423 cycles, 0 lost, 0 mismatches and 0 cycles of `s_axis_req_tready` low while the output is ready, in 852 s. On tree `68a12f3` (credit return without `rst_n`) it passes with the same figures, 21 minutes 50 seconds on one core with the model build | `make capacity` (`CapacityTest`, tree `6ee097b`) |
| Capacity at full size, default build: the data-center mix over all 256 VRFs with its /128 share, the 8,192-rule set and the 4,096-group set (generators in `dv/tests/cases`) inserted together, then deleted | 128K IPv4 and 32K IPv6 prefixes, 8K rules and 4K groups with no TABLE_FULL; free counts back at their reset values | all 131,072 IPv4 and 32,768 IPv6 prefixes, 8,192 rules and 4,096 groups (2,062 of 256 buckets) in, no TABLE_FULL in any table. 9,728 of the IPv6 prefixes are /128 routes in 9,728 of the 16,384 host way slots, stash unused. Fullest banks: node bank 5 at 70.8% (92,773 of 131,072 words), node bank 4 at 68.4%, bucket pool at 62.6%, result table at 61.9%, node bank 6 at 45.7%. 8,192 lookups checked (8 routes of every VRF of both families, 2,048 routes to groups, 2,048 rules), 0 mismatches. After every rule, route and group was deleted and a fence completed, all 96 free counts were back at their reset values and both ACL use counts at zero | `make capacity-full` (2 h 52 min (10,311 s wall, 10,175 s CPU, peak 310 MB), tree `ea1eee9`) |
| 8,192-rule set placed outside the overflow array, default build | at least 90% | 99.34% (8,192 of 8,192 accepted, 54 in the overflow array, the rules that cover no group pattern) | `make capacity-full` (tree `ea1eee9`) |
| 512-rule set placed outside the overflow array, 1/16 scale | at least 90% | 99.6% (512 of 512 accepted, 2 in the overflow array), 58,329 lookups checked, 0 mismatches | `dv/tests/top/test_top_acl.py` (`test_top_acl_placement_scale16`, tree `a89a319`) |
| Cells per layout unit, 1/16 scale | under 40,000 | every layout unit run under 40,000 (the units not run are listed in the implementation document, Synthesis); largest the ACL bucket bank 39,053, control 38,873, ACL overflow 38,848 and host update 38,484 (implementation document, Synthesis) | `make synth-units` on the RTL of `7168429` |
| Setup slack per layout unit at 360 MHz, ASAP7 slow corner, 1/16 scale | 0 or more | every unit timed meets 2,780 ps; least margins walk stage 8 +100.8 ps (to an output budgeted at 30% of the period), the result stage +188.9 ps (the credit bypass arc against its 250 ps, RTL of `dba0fa0`) and the bucket allocator +330.0 ps | `make synth-units` on the RTL of `7168429`, the front end and result stage on `dba0fa0` |
| Whole-chip setup slack at 360 MHz, ASAP7 slow corner, buffered module netlists linked | 0 or more | small +706.2 ps, 0 failing endpoints (1,137,804 cells, 138,651 flops) on the RTL of `68a12f3` (15 minutes 51 seconds with `SYNTH_JOBS=2`), with +1,551.9 ps on the credit bypass; 1/16 scale +632.4 ps, 0 failing endpoints (1,605,859 cells, 142,160 flops) on the RTL of `37197eb`, with +1,537.9 ps on the credit bypass from `m_axis_res_tready` to `s_axis_req_tready`; default +448.9 ps, 0 failing endpoints (2,726,085 cells, 247,726 flops) on the RTL of `39d2ce0`, before the credit bypass | `make synth-small`, `make synth` (`synth-scale16`, `synth-default`) |
| Route churn on the linked small-build netlist in Verilator, tree `9692289` | one top-level test passes on the synthesized netlist | `RouteChurnTest` passes, 8,908 lookups checked, 0 mismatches, 0 cycles of `s_axis_req_tready` low while the output is ready (on `b0ce9e3`, every printed figure and cycle count equalled the RTL run of the same seed, which was not compared on `9692289`) | `make netlist-sim` |
| Control outputs known after reset from unknown state, linked small-build netlist in Icarus, tree `9692289` | every valid and ready output and `irq` known | passes from the last reset cycle to cycle 1,084, through the init sweep and three lookups whose results leave 41 cycles after their requests (compile 131 s, run 274 s, 11.4 GB) | `make netlist-reset` |
| Line and branch coverage of `rtl/`, every `make test` run | 90% each | 99.1% of lines (3,922 of 3,959) and 98.8% of branches (4,747 of 4,804), tree `722a683`, with the fakeram models waived and the points of functions that run only at elaboration dropped. Every cover point of the test plan is hit, or excluded with its reason in `doc/coverage_waivers.txt` | `make coverage` (in `make ci`) |
| `make ci` on a clean clone, empty HOME | about half an hour | 2 cores (`taskset -c 6,7`) of a machine whose other cores ran two layouts, a synthesis run and simulations at a load of about 6 to 8, tree `d54df62`: 58 minutes, passed (lint, elaboration and formal 332 s, `make test` 2,272 s with 135 passed and 7 skipped, coverage 27 s with 99.1% of lines and 98.8% of branches, mutants 846 s with 48 killed and 1 waived), 112 CPU-minutes. 2 cores (`taskset -c 4,5`) of a machine whose other six cores ran a layout on four threads, a simulation and other jobs at a load of about 7 to 9, tree `7a2fda7`: 51 minutes, passed (lint, elaboration and formal 292 s, `make test` 2,002 s with 134 passed and 7 skipped, coverage 22 s, mutants 765 s), 99 CPU-minutes. Tree `846dc18` in the same way: 54 minutes, passed (lint, elaboration and formal 284 s, `make test` 2,120 s with 134 passed and 7 skipped by the `long`, `capacity` and `netlist` markers, coverage 31 s, mutants 810 s with 48 killed and 1 waived), 105 CPU-minutes in all. Tree `722a683`, with one top-level test fewer and before the offered-load checks, took 47 minutes and 91 CPU-minutes on two cores of the same machine under a similar load. On all 8 cores of the same machine, one of them shared with a simulation, tree `143b521` (whose code is that of `722a683`): 19 minutes, passed (lint, elaboration and formal 134 s, `make test` 676 s, coverage 28 s, mutants 277 s) | `.ci/run`, which prints the time of each phase, and `make test`, which sums `build/sim/times.tsv` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found by a test or
a review, with its reason.

- `make pnr` has passed 26 of the 37 layout units (implementation document, Layout): walk stages 8,
  6 and 5 (standing for all 14), the root stage, the root bank, both short-node banks, node banks 8
  and 6 (standing for the eleven 1,024-node and the two 2,048-node banks), the ACL rule bank, the
  front end, `top`, `walk`, the ACL lookup wrapper, the ACL group (standing for all 8, without their
  bucket tables), the ACL priority unit, the ACL bucket table (standing for all 16, without their
  banks), the host table and both of its way banks, the allocator set with the epoch unit, all
  five distinct allocators and the ECMP manager. The epoch unit also passes when laid out alone.
  `node_bank_5` fails hold and `result_stage` fails setup on one endpoint, as listed below. The
  others have not been run to the end, so release 1.0 is not made: `src_range`, `acl_bucket_bank`,
  `acl_overflow`, `control`, `route_engine`, `host_update`, `acl_engine`, `acl_engine_ports` and
  `acl_engine_sequencer`.
  `acl_overflow` (38,848 cells on a 121 µm die) was stopped on `ed7199a` in its first optimization
  pass of detailed routing, after a first pass that left 13,660 violations, at 13.4 GB, to keep
  memory for other runs. The ECMP manager, stopped the same way on `ed7199a`, passed on `b0ce9e3`
  on four cores: its detailed routing went from 13,838 violations after the first pass to 0 in
  seven passes and 52 minutes, at a peak of 15.2 GB. That run counted 3,724 pins, with the
  multiplexer function arguments, and placed them on M4 to M7. Counted on its ports (2,022), its
  pins now go on M4 and M5 of the same 135 µm die, and that layout has not been run.
- Detailed routing of a unit on a large die needs more memory than its cell count suggests: 7.5 GB
  for the root bank (4,428 cells on a 187 µm die) and 8.4 GB for node bank 5 (264 µm). The ACL
  engine's sequencer got a 252 µm die on `3551a68`, because the arguments of the multiplexer
  functions in its extracted netlist were counted as pins (14,644 for its 8,511). Its detailed
  routing there was stopped by the kernel at 10.1 GB in one run and passed 19.9 GB at 10% of its
  first pass in the next, where it was stopped to keep the machine's memory for other jobs. With
  the pins counted on its ports and placed on every track of M4 to M7, it gets a 73 µm die, on
  which the flow's `grt` target (run after the extraction of `make pnr`, on `66b0e92`) ends with
  no overflow, 56.6% of the routing resources in use and +567.3 ps setup and +38.2 ps hold slack
  estimated. A run of `make pnr`'s extraction and the flow's `grt` target on `53a91d2` gave the same
  overflow and use. Its detailed routing there, on four cores once the result stage's routing had
  freed its 17 GB, left 17,695 violations after the first pass (10 minutes, 7.4 GB peak, within the
  7 to 9 GB estimated from the units that routed). The second pass ended with 6,525, and the third
  had 5,726 open at 80% and 7.8 GB when the run was stopped to end the work, 35 minutes into
  detailed routing. Detailed routing was run again from that global route (the RTL and
  configuration of the unit are those of `68a12f3`) on four cores. Its passes left 17,695, 6,525,
  5,942, 509, 84, 59, 37 and 37 violations in 56 minutes at a peak of 9.1 GB. In the ninth pass,
  the first that takes the stubborn tiles, memory rose from 8.1 GB to 19.8 GB in 8 minutes, and the
  kernel stopped the run at 40% of that pass. The sequencer therefore misses layout after two
  attempts on a die sized for its pins, and 37 violations on its 73 µm die are its best figure.
  `src_range` (27,606 cells as the flow
  synthesized it) was stopped on `47c55fa` in its first detailed routing pass, 40% through with
  1,073 violations open after 50 minutes, to end the run. Its global route had no overflow and used
  13.8% of the routing resources, so it was slow rather than stuck. On `f567ffc` its flow to global
  routing (26,318 cells) took 22 minutes on two cores, ended with no overflow and 13.75% of the
  routing resources in use, and peaked at 1.0 GB. Its detailed routing has not been run there.
- A die sized for the cell area leaves too little edge for the pins of many units. The extracted
  units of `66b0e92` count `acl_engine_ports` 26,007 pins, `acl_engine` 9,362,
  `acl_engine_sequencer` 8,511, `control` 8,196, `acl_lookup` 6,053, `route_engine` 4,924,
  `acl_bucket_bank` 4,192, `host_update` 3,496 and `ecmp_manager` 2,022. Past a 100 µm pin side
  the configuration places their pins on M4 to M7, two tracks apart, and on every track where the
  pins would still set the die of a unit without macros (`acl_engine_sequencer`, `acl_engine` and
  `acl_engine_ports`). `acl_lookup` passes that way, and of the others only `acl_engine_sequencer`
  has been placed and routed globally that way. `acl_engine` (34,359 cells) and `route_engine`
  (36,073 cells) get dies of about 112 µm set by their cells, near the 121 µm of `acl_overflow`,
  whose detailed routing passed 13.4 GB.
- `control` has 47,518 cells as the flow synthesizes it on `66b0e92`, with 5,100 flops and 27
  register files. Its die of about 150 µm is set by its cells at 40% utilization and not by its
  pins. `ecmp_manager`, with 49,009 nets on a 135 µm die, peaked at 15.2 GB in detailed routing,
  so `control` in one piece is expected to need as much. Cutting its queues or its registers out
  as parts has not been tried.
- `acl_lookup` passes layout on `3fb971f` with 9.9 ps of hold slack at the fast corner, after
  routing took about 20 ps of the slack that hold repair had left. Its macro row and its 30 ps
  hold margin rest on that one run.
- `acl_engine_ports` has not been laid out. With a pin on every track of M4 to M7 and a quarter of
  the edge to spare, its 26,007 pins need a 223 µm die for 21,672 cells (2,023 µm²), and 178 µm with
  no edge to spare. On `66b0e92` the pin placer fits them on the 223 µm die (32,280 slots), and
  estimates 2.6 m of wire on the pin nets, against 0.19 m for the sequencer on its 73 µm die. That
  die is close to the 252 µm on which the sequencer's detailed routing passed 19.9 GB, so it is
  expected to need more. A die of 396 µm by 50 µm holds the same pins (32,282 slots) with 39% of the
  core area, and the pin placer estimates 1.3 m of wire on it. That shape has not been placed or
  routed further, and it is not in the configuration. Pins on M8 and M9 as well would take the side
  to 166 µm, but those layers are outside the platform's routing layers and its RC correlation.
  24,382 of the pins face `acl_lookup`: a 670-bit request copy and a 670-bit response for each of
  the 16 bucket tables and the overflow array, and the rule table's port. No layout unit below
  `apl_top` holds both the port block and the bucket tables, so joining the port block to the
  sequencer or the engine keeps all of them. A trial that left the request wires which only copy
  inputs to the routing between units (13,243 pins on a 228 µm die, two tracks apart) was still in
  global placement after 18 minutes and was stopped. With a pin on every track, those pins would
  need a 114 µm die. It is not adopted, because no unit would then time the 17-way fan-out of the
  670-bit request bus.
- `result_stage` fails setup on one endpoint on `b0ce9e3` (45,207 cells, 112,630 µm² with its
  macros, 40.7% of a 526 µm core, four cores, 102 minutes, 17.5 GB). Every net is routed with no
  DRC violation (3,085, 326, 150, 4 and 0 violations over five passes in 75 minutes), hold is met
  at both corners (+76.7 ps and +47.7 ps), and every other endpoint meets setup. The failing path
  runs from `rst_n` to the credit output `credit.release_credit` (-512.6 ps at the slow corner,
  -390.3 ps at the fast one), because `rst_n` gates `m_axis_res_tvalid` and so the leaving
  result's credit. The layout constraints give `rst_n` the late input budget (834 ps) and the
  credit output the bypass budget (2,124 ps), which leave less than nothing for the path, while
  the unit and chip timing runs leave `rst_n` untimed. The chip timing run therefore never times
  the paths by which `rst_n` gates the valid and ready outputs either. Giving `rst_n` the chip's
  556 ps input delay would leave the path the bypass arc's 100 ps, and it took 335 ps across this
  die. The credit return now leaves `rst_n` out (design review finding 32), because the intake
  reloads its credits and holds request tready low in reset, and that removes the failing path.
  The result stage has not yet been laid out again with that change.
- `node_bank_5` misses hold after two attempts, and its best run stands as the result. With the
  10 ps repair margin on `7168429` it missed by 24.8 ps at the fast corner and 15.3 ps at the slow
  one. With the 60 ps margin on `3551a68` (9,889 cells, 27,772 µm², 264 µm die, no DRC, every net
  routed, 78 minutes, 8.4 GB) it misses by 16.6 ps at the slow corner and 2.9 ps at the fast one,
  where global routing had estimated +56.9 ps. The failing path runs from the input `slot.addr[3]`,
  whose minimum input delay is 20 ps, through one gate to the address of a `fakeram7_2048x39`.
  Clock tree synthesis balances the macros against the register tree with nine delay buffers and
  then drives four macros from one buffer (108 fF, 97 ps slew), so their clock arrives 125 ps after
  the registers' in the routed design, and the macro's hold time is 50 ps. Hold repair runs only
  before detailed routing, so the routed clock load is not seen. A clock buffer per macro or a
  hold repair after routing is the next step and has not been tried. `root_bank`, which missed
  hold by 13.4 ps with the 10 ps margin, passes with the 60 ps margin (29.3 ps at the fast corner).
- The allocator units stopped in the flow's first synthesis step on `7168429`, because the cut-out
  netlist held `$bwmux` cell instances that slang cannot read, and so did `control` and
  `ecmp_manager`. `acl_overflow` stopped after an hour of synthesis at its 8-entry by 670-bit flop
  array (5,360 bits), which the flow refuses as a memory over 4,096 bits. Extraction now lowers
  those muxes and maps such arrays to flops, and all five allocator units have passed since then.
  `ecmp_manager` and `acl_overflow` were run again on `ed7199a` and stopped in detailed routing as
  listed above, and `control` has not been run again.
- The epoch unit routes without a change to its floorplan, configuration or RTL (implementation
  document, Layout). Its global route has no overflow, 11.9% of the routing resources are used
  (28.9% of M2 and 24.8% of M3), and its signal pin density per µm² of cell area (24.0) is that of
  the ACL rule bank (24.6). The earlier run, stopped after 90 minutes in detailed routing on two
  cores of a loaded machine, was slow rather than stuck. Its pin access alone took 22 minutes, a run
  at a load of about 20 took 11 minutes for the same step, and the run that passed, at a load of
  about 12, took 2 minutes 41 seconds. Its first detailed routing pass left the same 2,438
  violations. `alloc_set`, which contains it, passes on `47c55fa`.
- The netlist checks run on the small netlist only (implementation document, Netlist checks), last
  on the tree `9692289`. The checks have not been run on the 1/16-scale netlist, because its
  libraries alone would take about 150 minutes of library runs (the small build's 104 minutes
  scaled by cell count), after a `make synth-scale16` of its own. `make netlist-reset` sends three
  lookups, so the request port never uses up its 64 credits there, and the path from
  `m_axis_res_tready` to `s_axis_req_tready` with every credit taken is not seen at gate level in
  Icarus. It needs 11.4 GB for the small netlist, so it cannot share a machine with a large layout
  run. Of the 145 library logs of the run on `9692289`, 10 hold warnings, all 541 of them
  UNOPTFLAT (a vector whose bits Verilator cannot order through the cells), and none was looked
  into further.
- The deferred-free queue cannot fill at the top level. By the epoch rule it holds at most 60
  of its 64 entries, so its full-queue point there is excluded in `doc/coverage_waivers.txt`, and
  `u_deferred_top_fill_chk` asserts the bound. The heaviest filing the engines produce reaches 17
  entries (`DeferredFreeTest` in `test_top_queues.py`: one route delete's 15 frees, a rule delete
  and a group delete), so the assertion runs well below its bound at the top level. Only the
  epoch unit and allocator set tests fill the queue.
- No top-level test makes a commit wait for the epoch (`EPOCH.HOLD`). That wait needs a fourth
  commit that advances the epoch before the lookups of the epoch three back have passed cycle 36 and
  its frees have been released, and only the route, ACL and ECMP engines advance it, each starting
  its next command after its commit is written. `DeferredFreeTest` read `EPOCH.HOLD` in none of 516
  back-to-back reads over four rounds of route, rule and group deletes, and `ReplaceBurstTest` in
  none of 148 reads while 20 deletes and inserts of one prefix ran with up to 14 frees pending and
  at most two epochs busy (tree `f0ab74e`). The corner case of replacing one prefix faster than
  epochs drain is therefore run with frees pending but no commit held. The hold is covered by the
  epoch unit and commit sequencer unit tests and the reclamation proof.
- The full-queue points of the ACL rule table update queue, the output FIFO and the top-level
  order queue are excluded in `doc/coverage_waivers.txt` because those queues cannot fill, and a
  bound checker asserts each.
  The dispatcher's order and own queues and the completion queue offer no push while full, so
  their full-queue points are the covers of `apl_queue_fill_chk`, which are hit in the control
  unit test and, except for the order queue, at the top level.
- `apl_crc`, `apl_secded_enc` and `apl_popcount` have no line or branch point, because their logic
  is continuous assignments, which Verilator's line coverage does not count. Their only points
  were in constant functions that run while the model is built, and the report drops those.
  Their logic is checked by the primitive tests under `dv/tests/unit/common`, which add no
  coverage.
- Make-before-break visibility, with the error report and placement of a chain stopped by an
  uncorrectable answer, is proven unbounded (abc pdr) only at two slots per bucket and two
  buckets per table. `make formal` proves chains of two moves (35 seconds of CPU time for the host
  build and 17 for the ACL build on `3f32e44`) and keeps the bounded abc bmc3 runs at depths 20
  and 21. `make formal-unbounded` proves chains of three moves (294 and 68 seconds), where the host
  build needs a 2-bit entry because pdr with the 3-bit entry was stopped after 15 minutes at frame
  47. With four slots and four buckets per table, pdr did not close in about 4 minutes.
- An ECMP member command on a 256-bucket group takes up to about 2,200 cycles (bounds in the
  interface specification) and holds the commit order meanwhile, so route and ACL commands queued
  behind it commit that much later. The requirements set no rate for member commands. With one
  member command per 20 route changes in the queue, the route and rule change targets are still
  met (see Measured results). The ECMP element and member register files are per-command scratch
  without SECDED.
- An error injection waits while its bank holds a staged word, so it completes only after the
  engine's commit.
- `make ci` takes longer than the half hour it aims at: 58 minutes and 112 CPU-minutes on two cores
  of a machine whose other cores ran other jobs (tree `d54df62`, Measured results). CPU times on that
  machine varied by up to 15% between runs of the same build, and a loaded machine took 112 minutes
  on `327b9a5`, so a slow two-core machine has less margin to the two-hour limit than these figures
  suggest. Every bucket table, bank, stage and group instance carries its own parameter
  (`TABLE_ID`, `GROUP`, `STAGE`), so Verilator specializes each instance and compiles no repeated
  module once. Making those parameters ports would cut the top-level builds, which are 58% of the
  build time, and changes the RTL of the layout units.
- Two top-level tests run on the default build, both outside `make test` and CI:
  `test_top_default.py` with `pytest -m long` and the full-size capacity run with `make
  capacity-full`. The full-size capacity run looks up its sample only after the fill, with no
  command running. Lookups under changes at full occupancy run only at 1/16 scale, in `make
  capacity`, where node bank 4, the host table, the overflow array and the rule and group IDs
  reach their full point but the bucket pool (59.8% of its words) and the ACL bucket tables (about
  a quarter of their slots) do not, so no member command or cuckoo chain runs against a full pool
  or full buckets there. The whole-walk test does not run on the default build (its init sweep
  takes 131,072 cycles). Otherwise the default build is covered by the stage tests, the result,
  control, ECMP, route and allocator unit tests, lint and elaboration. The build overrides other
  than VRF count, node depth, ACL groups and ECMP buckets are built only at their preset values.
- Mutant m010 survives its test and is waived as equivalent. `make mutants-equivalent` proves it
  at the result stage of the small build, but runs outside `make ci`. Rows m023 and m031
  left the table with the ECMP member CAM, whose lines they named, and m021, m024 and m037 because
  they did not build.
