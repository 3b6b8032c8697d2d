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

The specification is in `doc/`: `architecture.rst` (units, pipeline, tables, trie layout, rule
placement, commit and epoch rules), `interface.rst` (ports, request and result layouts, commands,
registers, ordering), `ordering_model.rst` (the Murphi models), `design_review.rst` (plan review
findings and the tests that cover them) and `verification.rst` (test plan). Software sees the block
through `sw/apl_regs.h`.

## Features

- One lookup per cycle, 41 cycles from request handshake to result for both families, results in
  request order. Credit-based intake against a 64-entry output FIFO, so output backpressure stops
  intake and never loses a lookup, and `s_axis_req_tready` stays high while `m_axis_res_tready`
  is high.
- Per-VRF route trie: a 256-entry root block on the first 8 address bits, short nodes for /0 to
  /7, and 14 stride-4 stages (one node bank each) with popcount addressing. IPv4 uses stages 1 to
  6 and passes 7 to 14 without reading them. IPv6 goes to /64.
- ACL lookup: a 320-bit key with two 64-entry port range matchers after the range-addressable
  table of the CLNS memory-reduction paper (Section III.A), 2 to 8 hash groups of two bucket tables
  of four ternary slots, compared in the cycle after the read, a flop overflow array compared in
  parallel, priority resolution over six cycles and the rule-table read for the action (permit,
  deny, redirect, trap, policer and counter indices).
- IPv6 host table lookup: two ways of four-entry buckets indexed by CRC-32 and CRC-32C of VRF and
  address, and an 8-entry flop stash, read beside the walk. A hit overrides the walk and skips the
  result table.
- Result stage with the result table, ECMP groups of 64 or 256 buckets selected by the flow hash,
  the next-hop table and the outcome merge with its order of precedence.
- Every table RAM behind a SECDED table bank with a fixed-timing lookup slot, a maintenance port
  served only in free slots, a staged commit written by the commit token, an init sweep, a
  scrubber and error injection. Arrays over 4,096 bits map to ASAP7 fakeram macros.
- Route engine (insert, replace, delete, audits) that rebuilds the changed path copy-on-write into
  fresh arrays and commits with one word, and restores the allocator reserve after a delete that
  took it. ECMP manager (next-hop write, group create and delete, member add, remove and swap by
  the resilient reassignment rule, audits). ACL engine (rule insert with bounded make-before-break
  cuckoo moves and overflow fallback, rule delete with deferred release of the rule ID, group
  pattern, range write and swap, audits of every ACL table).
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

An integrator sets a build parameter with a define that overrides the preset (`APL_VRF_COUNT`,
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
| `make elab` | Yosys (`read_slang`) reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | every cocotb unit and top-level test under `dv/tests` on Verilator, fixed seeds, bound checkers on, longest first; tests that build the same model share it |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy and runs only the pytest node and cocotb test its row names; each named test also runs once on the unchanged design, and a kill counts only where that passes |

These run outside `make ci`:

| Target | What it does | Why it is outside CI |
|---|---|---|
| `make test-scale16` | the top-level lookup, route and ACL placement tests on the 1/16-scale build | the Verilator model of the 1/16-scale top level spends about half an hour compiling one precompiled header on one core |
| `make capacity` | the 1/16-scale capacity run on the generated data-center mix | about 50 minutes of simulation on a loaded machine |
| `make synth` | Yosys with the slang front end on the 1/16-scale and default builds, mapped to ASAP7 cells, then OpenSTA at 360 MHz at the slow corner | hours of run time; see the known issues |
| `make model` | the Murphi ordering models (`dv/murphi/`, needs the `rumur` package) | model checking, run when the protocol changes |
| `pytest -m long dv/tests/top/test_top_builds.py` | the top-level test on the max build | its init sweep alone is 524,288 cycles |

## Measured results

Each figure is printed by the named test, which `make test` runs on the small build unless stated.
The 1/16-scale top-level tests run under `make test-scale16`.
Targets are the requirements' figures.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Lookup latency, request handshake to result | at most 64 cycles, equal for both families | 41 cycles for IPv4 and IPv6 on every result taken with the output idle | `dv/tests/top/test_top_lookup.py` (random traffic) |
| Lookups lost at 83% offered load with random output backpressure | 0 | 0 of 24,000 (small) and 0 of 12,000 (1/16 scale) | `dv/tests/top/test_top_lookup.py` |
| Cycles with `s_axis_req_tready` low while `m_axis_res_tready` is high | 0 | 0 | `dv/tests/top/test_top_lookup.py` |
| The same two figures with route updates running, 1/16 scale | 0 and 0 | 0 lost of 17,958 results, 0 cycles, requests accepted in 81.1% of cycles | `dv/tests/top/test_top_routes.py` (`test_top_routes_scale16`) |
| The same with 1,200 ACL rule commands (1,078 changes) and route changes running, output ready 70% of cycles | 0 and 0 | 0 lost of 52,459, 0 mismatches, no result outside its version window | `dv/tests/top/test_top_acl.py` (`test_top_acl_churn_small`) |
| Route changes at 83% load, 1/16 scale, 200 IPv4 changes with up to 16 queued | at least 1 per 1,800 cycles | 22.8 per 1,800 cycles; one at a time, push to completion mean 75, max 108 cycles | `dv/tests/top/test_top_routes.py` (`test_top_routes_scale16`) |
| Route change, command to completion, 17% of bank cycles free | at most 1,800 cycles per change | mean 105, max 215 cycles (400 IPv4 changes) | `dv/tests/unit/route/test_route_engine.py` (rate) |
| ACL rule changes at 83% load with route changes running | at least 1 per 18,000 cycles | 232 per 18,000 cycles (300 changes in 23,234 cycles); push to completion mean 486, max 685 cycles with up to 8 queued; 0 cycles of `s_axis_req_tready` low while the output is ready | `dv/tests/top/test_top_acl.py` (`test_top_acl_small`, rate) |
| ACL rule change, command to completion, 83% lookup load, one at a time | none stated | mean 51, max 115 cycles | `dv/tests/unit/acl_engine/test_acl_engine.py` (`acl_change_rate`) |
| ECMP member add, 256 buckets, 17% free cycles, 1/16 scale | none stated | mean 291, max 857 cycles | `dv/tests/unit/ecmp/test_ecmp_groups.py` |
| Double-bit error in a stage-3 node while commits run at 83% load | trap result, logged address, repair by audit write | 4,913 lookups checked, 0 lost, 0 mismatches | `dv/tests/top/test_top_corner.py` (node error during commits) |
| Mutants killed | 30 rows or more, at most two waived | 41 rows: 39 killed, 2 waived (5 minutes 41 seconds on 8 cores with a warm compiler cache) | `make mutants` |
| Capacity at 1/16 scale, generated data-center mix (`dv/tests/cases/dc_prefix_mix.py`) | 8K IPv4 and 2K IPv6 prefixes | all 8,192 IPv4 and 2,048 IPv6 prefixes in, no TABLE_FULL, 3,000 lookups of them checked; fullest banks: node bank 5 at 67%, bank 14 at 64%, result table at 66% | `make capacity` (run before the ACL and host-table units were merged, with the same depths; about 51 minutes on a loaded machine) |
| 512-rule set placed outside the overflow array, 1/16 scale | at least 90% | not measured (see known issues) | `dv/tests/top/test_top_acl.py` (`test_top_acl_placement_scale16`) |
| `make ci` on a clean clone, empty HOME | about 10 minutes | not timed end to end after the last changes; on 8 cores, lint and elaboration about 8 minutes, and the tests other than the 1/16-scale top level about 25 minutes | `.ci/run` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found by a test or
a review, with its reason.

- The host table's update path is not built. Its lookup side is connected, but its maintenance
  ports are held idle at the top level, so the ways and the stash stay empty and every IPv6 lookup
  is a host miss. /128 route commands and host-table audits complete with BAD_COMMAND, and
  `dv/tests/top/test_top_host.py` is an expected failure until they are built. `dv/verilator.vlt`
  waives the unused responses of those ports for the same reason.
- An ACL insert whose mover reads an uncorrectable word after at least one cuckoo move has been
  written completes with ECC_ERROR, but the moved rules keep a stale second copy, which still
  matches after that rule is deleted. Only the case where no move has been written yet is tested.
  This is a data-corruption case that a release must fix.
- The 1/16-scale top-level tests left `make test` for `make test-scale16`, because their model's
  C++ compile alone takes about half an hour on one core, which would put `make ci` on two cores
  past its limit. The 1/16-scale figures in the table were measured before the ACL and host-table
  units were merged. Removing `--public-flat-rw` from the cocotb build, which makes every signal
  public and the model's root header 27 MB, would cut that compile.
- The 512-rule ACL placement target at 1/16 scale is not measured: `test_top_acl_placement_scale16`
  is in the suite but has not been seen to pass. The placement procedure of the reference model
  puts 510 of the 512 rules in groups, which is a model figure and not a measurement.
- The ACL lookup unit test runs on the small build (2 groups) only. The 8-group builds are linted
  and elaborated, and the 1/16-scale top-level lookup and route tests run with 8 empty groups.
- `make synth` has not finished on either build, so no cell count, slack or failing path exists.
  On a heavily loaded 8-core machine the 1/16-scale run did not finish in 110 minutes, and the
  360 MHz figure still rests on per-unit logic estimates (the ACL correct-and-compare cycle is
  about 25 gate levels by estimate).
- At 1/16 scale the allocator set (about 69K flops by the interrupted synthesis run's mapping log)
  and the ECMP member table (about 55K cells synthesized alone) are each over the 40,000-cell
  layout limit per unit. The member table compares all 256 entries in parallel, and shrinking it
  needs a design change that the architecture review should see first.
- Each ACL bucket bank keeps one 2,680-bit read register for maintenance and scrub reads, so the
  flop cost of review finding 8 is only partly removed.
- The max build's top-level test (`-m long`) has not passed: its first run stopped at the
  testbench's watchdog inside the 524,288-cycle init. The max build has lint and elaboration only.
  The build overrides other than VRF count, node depth, ACL groups and ECMP buckets are built only
  at their preset values.
- The ECMP member remove's reserve restore frees its new block straight to the allocator after a
  short settle, where the Reserve section of the architecture sends those blocks through deferred
  free. In the allocator set, an allocator is told that frees are pending only while they sit in
  the deferred queue, not while one is being released; whether a grant in that window can answer
  Full has not been checked.
- `make ci` is far past its ten-minute aim and has not been timed end to end on two cores. Most
  of it is Verilator's C++ compile of the top-level models and the long top-level ACL tests.
- Coverage and formal proofs (SymbiYosys) are not written, and `make pnr` does not exist yet.
- The whole-walk test does not run on the default build (its init sweep takes 131,072 cycles).
  The default build is covered by the stage tests, the result, control, ECMP, route and allocator
  unit tests, lint and elaboration.
- Two mutants are waived (reasons in `dv/mutants/mutants.tsv`): m010 as equivalent, and m031,
  which no test kills and whose equivalence is not proven.
